[tasks]
prove
data

[options]
mode prove
data: depth 4

[engines]
prove: abc pdr
data: smtbmc yices

[script]
prove: read_slang --no-implicit-memories -DFORMAL -I . cfi_pkg.sv cfi_fifo.sv cfi_sram_1p.sv cfi_ingest.sv cfi_corner_turn.sv cfi_ct_formal.sv --top cfi_ct_formal
data: read_slang --no-implicit-memories -DFORMAL -DCFI_FORMAL_DATA -I . cfi_pkg.sv cfi_fifo.sv cfi_sram_1p.sv cfi_ingest.sv cfi_corner_turn.sv cfi_ct_formal.sv --top cfi_ct_formal
prep -top cfi_ct_formal
prove: select -assert-count 19 t:$check r:FLAVOR=assert %i
data: chformal -assert2assume cfi_ct_formal/u_corner_turn.* cfi_ct_formal/FormalAddrInBank
data: select -assert-count 65 t:$check r:FLAVOR=assert %i

[files]
rtl/cfi_assert.svh
rtl/cfi_pkg.sv
rtl/cfi_fifo.sv
rtl/cfi_sram_1p.sv
rtl/cfi_ingest.sv
rtl/cfi_corner_turn.sv
dv/formal/cfi_ct_formal.sv
