[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 4

[engines]
smtbmc yices

[script]
prove: read_slang -DFORMAL -I . cfi_pkg.sv fakeregfile_64x64.sv cfi_sram_1r1w.sv cfi_ctrl_coef.sv cfi_ctrl.sv cfi_ctrl_formal.sv --top cfi_ctrl_formal
cover: read_slang -DFORMAL -DCFI_FORMAL_FREE_START -I . cfi_pkg.sv fakeregfile_64x64.sv cfi_sram_1r1w.sv cfi_ctrl_coef.sv cfi_ctrl.sv cfi_ctrl_formal.sv --top cfi_ctrl_formal
prep -top cfi_ctrl_formal
prove: select -assert-count 31 t:$check r:FLAVOR=assert %i
cover: chformal -assert -remove
cover: select -assert-count 12 t:$check r:FLAVOR=cover %i

[files]
rtl/cfi_assert.svh
rtl/cfi_pkg.sv
dv/macros/fakeregfile_64x64.sv
rtl/cfi_sram_1r1w.sv
rtl/cfi_ctrl_coef.sv
rtl/cfi_ctrl.sv
dv/formal/cfi_ctrl_formal.sv
