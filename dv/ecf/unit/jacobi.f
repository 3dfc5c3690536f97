+incdir+dv/ecf/model
+incdir+dv/ecf/unit
dv/ecf/model/cfi_ecf_model_pkg.sv
dv/ecf/unit/tb_jacobi.sv
