[tasks]
prove
progress
cover

[options]
prove: mode prove
prove: depth 24
progress: mode bmc
progress: depth 40
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories -DFORMAL -I . cfi_das_pkg.sv cfi_fifo.sv cfi_sram_1r1w.sv cfi_das_sum.sv cfi_das_output.sv cfi_das_order_formal.sv --top cfi_das_order_formal
prep -top cfi_das_order_formal
flatten
memory_map
zinit -all
opt -full
opt_clean -purge
prove: chformal -remove c:OrderProgress
prove: select -assert-count 22 t:$check r:FLAVOR=assert %i
progress: select -assert-count 23 t:$check r:FLAVOR=assert %i

[files]
rtl/cfi_assert.svh
rtl/cfi_das_pkg.sv
rtl/cfi_fifo.sv
rtl/cfi_sram_1r1w.sv
rtl/cfi_das_sum.sv
rtl/cfi_das_output.sv
dv/das/formal/cfi_das_order_formal.sv
