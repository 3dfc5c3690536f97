+incdir+dv/unit
+incdir+dv/model
dv/model/cfi_model_pkg.sv
dv/unit/tb_spatial_avg.sv
