+incdir+dv/unit
+incdir+dv/model
dv/model/cfi_model_pkg.sv
dv/unit/tb_wall_filter.sv
