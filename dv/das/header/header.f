dv/das/header/tb_das_regs_header.sv
dv/das/header/cfi_das_regs_values.c
