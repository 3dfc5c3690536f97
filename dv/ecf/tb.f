+incdir+dv/ecf/model
+incdir+dv/ecf/tb
+incdir+dv/ecf/tests
dv/ecf/model/cfi_ecf_model_pkg.sv
dv/ecf/tb/cfi_ecf_tb_if.sv
dv/ecf/tb/cfi_ecf_tb_dut.sv
dv/ecf/tb/cfi_ecf_tb_pkg.sv
dv/ecf/tests/cfi_ecf_tests_pkg.sv
dv/ecf/tb/tb_ecf.sv
