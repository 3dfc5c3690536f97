[tasks]
prove
races
counters

[options]
prove: mode prove
prove: depth 3
races: mode cover
races: depth 12
counters: mode cover
counters: depth 4

[engines]
smtbmc yices

[script]
prove: read_slang -DFORMAL -I . cfi_das_pkg.sv cfi_das_ctrl_pages_free.sv cfi_das_ctrl.sv cfi_das_ctrl_formal.sv --top cfi_das_ctrl_formal
races: read_slang -DFORMAL -I . cfi_das_pkg.sv cfi_das_ctrl_pages_free.sv cfi_das_ctrl.sv cfi_das_ctrl_formal.sv --top cfi_das_ctrl_formal
counters: read_slang -DFORMAL -DCFI_FORMAL_FREE_START -I . cfi_das_pkg.sv cfi_das_ctrl_pages_free.sv cfi_das_ctrl.sv cfi_das_ctrl_formal.sv --top cfi_das_ctrl_formal
prep -top cfi_das_ctrl_formal
techmap t:$shiftx
setundef -anyseq
prove: select -assert-count 42 t:$check r:FLAVOR=assert %i
prove: chformal -cover -remove
races: chformal -assert -remove
races: chformal -cover -remove */c:*Seen
races: select -assert-count 4 t:$check r:FLAVOR=cover %i
counters: chformal -assert -remove
counters: chformal -cover -remove t:$check r:FLAVOR=cover %i */c:*Seen %d
counters: select -assert-count 8 t:$check r:FLAVOR=cover %i

[files]
rtl/cfi_assert.svh
rtl/cfi_das_pkg.sv
dv/das/formal/cfi_das_ctrl_pages_free.sv
rtl/cfi_das_ctrl.sv
dv/das/formal/cfi_das_ctrl_formal.sv
