+incdir+dv/ecf/model
dv/ecf/model/cfi_ecf_model_pkg.sv
dv/ecf/model/tb_ecf_model_selftest.sv
