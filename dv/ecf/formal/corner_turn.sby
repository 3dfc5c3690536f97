[tasks]
prove
data
reach
order

[options]
prove: mode prove
data: mode bmc
data: depth 24
reach: mode cover
reach: depth 24
order: mode prove
order: depth 2

[engines]
prove: abc pdr
data: abc bmc3
reach: smtbmc yices
order: smtbmc yices

[script]
prove: read_slang --no-implicit-memories -DFORMAL -I . cfi_ecf_pkg.sv cfi_fifo.sv cfi_sram_1p.sv cfi_ecf_ingest.sv cfi_ecf_corner_turn.sv cfi_ecf_ct_formal.sv --top cfi_ecf_ct_formal
data: read_slang --no-implicit-memories -DFORMAL -DCFI_FORMAL_DATA -I . cfi_ecf_pkg.sv cfi_fifo.sv cfi_sram_1p.sv cfi_ecf_ingest.sv cfi_ecf_corner_turn.sv cfi_ecf_ct_formal.sv --top cfi_ecf_ct_formal
reach: read_slang --no-implicit-memories -DFORMAL -DCFI_FORMAL_DATA -I . cfi_ecf_pkg.sv cfi_fifo.sv cfi_sram_1p.sv cfi_ecf_ingest.sv cfi_ecf_corner_turn.sv cfi_ecf_ct_formal.sv --top cfi_ecf_ct_formal
order: read_slang --no-implicit-memories -DFORMAL -DCFI_FORMAL_ORDER -I . cfi_ecf_pkg.sv cfi_fifo.sv cfi_sram_1p.sv cfi_ecf_ingest.sv cfi_ecf_corner_turn.sv cfi_ecf_ct_formal.sv --top cfi_ecf_ct_formal
prep -top cfi_ecf_ct_formal
prove: select -assert-count 23 t:$check r:FLAVOR=assert %i
data: select -assert-count 26 t:$check r:FLAVOR=assert %i
order: chformal -assert2assume c:u_corner_turn.Formal* c:FormalAddrInBank
order: select -assert-count 96 t:$check r:FLAVOR=assert %i
order: select -assert-count 24 t:$check r:FLAVOR=assume %i

[files]
rtl/cfi_assert.svh
rtl/cfi_ecf_pkg.sv
rtl/cfi_fifo.sv
rtl/cfi_sram_1p.sv
rtl/cfi_ecf_ingest.sv
rtl/cfi_ecf_corner_turn.sv
dv/ecf/formal/cfi_ecf_ct_formal.sv
