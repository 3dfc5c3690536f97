dv/ecf/header/tb_ecf_regs_header.sv
dv/ecf/header/cfi_ecf_regs_values.c
