+incdir+dv/ecf/model
dv/ecf/model/cfi_ecf_model_pkg.sv
dv/ecf/unit/tb_solver.sv
