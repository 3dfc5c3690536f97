dv/header/tb_regs_header.sv
dv/header/cfi_regs_values.c
