+incdir+dv/model
+incdir+dv/tb
+incdir+dv/tests/cases
dv/model/cfi_model_pkg.sv
dv/tb/cfi_tb_if.sv
dv/tb/cfi_tb_dut.sv
dv/tb/cfi_tb_pkg.sv
dv/tests/cases/cfi_tests_pkg.sv
dv/tb/tb.sv
