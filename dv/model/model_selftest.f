+incdir+dv/model
dv/model/cfi_model_pkg.sv
dv/model/tb_model_selftest.sv
