+incdir+dv/das/model
+incdir+dv/das/tb
+incdir+dv/das/tests
dv/das/model/cfi_das_model_pkg.sv
dv/das/tb/cfi_das_tb_if.sv
dv/das/tb/cfi_das_tb_pkg.sv
dv/das/tb/cfi_das_tb_dut.sv
dv/das/tests/cfi_das_tests_pkg.sv
dv/das/tb/tb_das.sv
