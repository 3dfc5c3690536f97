[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -DFORMAL -I . cfi_ecf_pkg.sv cfi_skid.sv cfi_fifo.sv cfi_sram_1p.sv cfi_ecf_bs_out_buffer.sv cfi_ecf_block_store.sv block_store_formal.sv --top cfi_ecf_block_store_formal
prep -top cfi_ecf_block_store_formal
flatten
zinit -all
opt -full

[files]
rtl/cfi_assert.svh
rtl/cfi_ecf_pkg.sv
rtl/cfi_skid.sv
rtl/cfi_fifo.sv
rtl/cfi_sram_1p.sv
rtl/cfi_ecf_bs_out_buffer.sv
rtl/cfi_ecf_block_store.sv
dv/ecf/formal/block_store_formal.sv
