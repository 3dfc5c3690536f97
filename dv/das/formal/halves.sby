[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 36
cover: mode cover
cover: depth 28

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --no-implicit-memories --empty-blackboxes -DFORMAL -I . cfi_das_pkg.sv cfi_das_recip_table_pkg.sv cfi_fifo.sv cfi_sram_1p.sv cfi_sram_1r1w.sv fakeram7_256x256_free.sv fakeregfile_64x64_free.sv cfi_das_ingest.sv cfi_das_lg_recip.sv cfi_das_lg_step.sv cfi_das_linegen.sv cfi_das_halves_formal.sv --top cfi_das_halves_formal
cutpoint -blackbox
prep -top cfi_das_halves_formal
flatten
memory_map
opt -full
opt_clean -purge

[files]
rtl/cfi_assert.svh
rtl/cfi_das_pkg.sv
rtl/cfi_das_recip_table_pkg.sv
rtl/cfi_fifo.sv
rtl/cfi_sram_1p.sv
rtl/cfi_sram_1r1w.sv
dv/das/formal/fakeram7_256x256_free.sv
dv/das/formal/fakeregfile_64x64_free.sv
rtl/cfi_das_ingest.sv
rtl/cfi_das_lg_recip.sv
rtl/cfi_das_lg_step.sv
rtl/cfi_das_linegen.sv
dv/das/formal/cfi_das_halves_formal.sv
