`verilator_config
// the package also serves the testbench and the register header, so not every constant has a user in the RTL
lint_off -rule UNUSEDPARAM -file "*rtl/cfi_pkg.sv"
// assertions are disabled on the asynchronous reset, which is the only synchronous use of it
lint_off -rule SYNCASYNCNET
lint_off -rule UNUSEDPARAM -file "*rtl/cfi_ecf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/cfi_das_pkg.sv"
