+incdir+dv/das/model
dv/das/model/cfi_das_model_pkg.sv
dv/das/model/tb_das_model_selftest.sv
dv/das/model/tb_das_model_cases.sv
