+incdir+dv/model
+incdir+dv/tb
dv/model/cfi_model_pkg.sv
dv/tb/cfi_tb_if.sv
dv/tb/cfi_tb_dut.sv
dv/tb/cfi_tb_pkg.sv
dv/numpy/tb_clutter.sv
