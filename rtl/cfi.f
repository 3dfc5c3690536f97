+incdir+rtl
rtl/cfi_pkg.sv
rtl/cfi_skid.sv
rtl/cfi_fifo.sv
rtl/cfi_top.sv
