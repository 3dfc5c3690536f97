[tasks]
count
page
wchan
progress
order
data

[options]
count: mode prove
count: depth 2
page: mode prove
page: depth 2
wchan: mode prove
wchan: depth 2
progress: mode prove
progress: depth 3
order: mode bmc
order: depth 20
data: mode bmc
data: depth 14

[engines]
count: smtbmc bitwuzla
page: smtbmc bitwuzla
wchan: smtbmc bitwuzla
progress: smtbmc bitwuzla
order: abc bmc3
data: abc bmc3

[script]
count: read_slang -DFORMAL -I . cfi_pkg.sv cfi_fifo.sv cfi_skid.sv cfi_sram_1r1w.sv cfi_aw_planner.sv cfi_axi_writer.sv cfi_wr_formal.sv --top cfi_wr_formal
page: read_slang -DFORMAL -I . cfi_pkg.sv cfi_fifo.sv cfi_skid.sv cfi_sram_1r1w.sv cfi_aw_planner.sv cfi_axi_writer.sv cfi_wr_formal.sv --top cfi_wr_formal
wchan: read_slang -DFORMAL -I . cfi_pkg.sv cfi_fifo.sv cfi_skid.sv cfi_sram_1r1w.sv cfi_aw_planner.sv cfi_axi_writer.sv cfi_wr_formal.sv --top cfi_wr_formal
progress: read_slang -DFORMAL -I . cfi_pkg.sv cfi_fifo.sv cfi_skid.sv cfi_sram_1r1w.sv cfi_aw_planner.sv cfi_axi_writer.sv cfi_wr_formal.sv --top cfi_wr_formal
order: read_slang -DFORMAL -DCFI_FORMAL_ORDER -I . cfi_pkg.sv cfi_fifo.sv cfi_skid.sv cfi_sram_1r1w.sv cfi_aw_planner.sv cfi_axi_writer.sv cfi_wr_formal.sv --top cfi_wr_formal
data: read_slang -DFORMAL -DCFI_FORMAL_DATA -I . cfi_pkg.sv cfi_fifo.sv cfi_skid.sv cfi_sram_1r1w.sv cfi_aw_planner.sv cfi_axi_writer.sv cfi_wr_formal.sv --top cfi_wr_formal
prep -top cfi_wr_formal
count: chformal -assert -remove t:$check r:FLAVOR=assert %i cfi_wr_formal/u_writer.FormalOutstandingMax %d cfi_wr_formal/u_writer.FormalIssuedMax %d cfi_wr_formal/u_writer.FormalBOnlyOutstanding %d cfi_wr_formal/u_writer.FormalBOnlyIssued %d cfi_wr_formal/u_writer.FormalAcceptedIssued %d cfi_wr_formal/FormalCountsMatch %d
count: cutpoint w:u_writer.aw_head w:u_writer.w_token w:u_writer.w_len w:u_writer.w_last_beat w:u_writer.burst_valid
count: select -assert-count 6 t:$check r:FLAVOR=assert %i
page: chformal -assert -remove t:$check r:FLAVOR=assert %i cfi_wr_formal/u_writer.FormalAwMaxBurst %d cfi_wr_formal/u_writer.FormalAwNo4kCross %d cfi_wr_formal/u_writer.FormalQueueInPage %d cfi_wr_formal/u_writer.FormalInLineLegal %d cfi_wr_formal/u_writer.u_planner.FormalLinesLegal %d cfi_wr_formal/u_writer.u_planner.FormalLineQueuePointers %d cfi_wr_formal/u_writer.u_planner.FormalInflightBound %d cfi_wr_formal/u_writer.u_planner.FormalInflightCount %d
page: select -assert-count 8 t:$check r:FLAVOR=assert %i
wchan: chformal -assert -remove t:$check r:FLAVOR=assert %i cfi_wr_formal/u_writer.FormalAwWholeBurstBuffered %d cfi_wr_formal/u_writer.FormalWInsideBurst %d cfi_wr_formal/u_writer.FormalWBurstNotTooLong %d cfi_wr_formal/u_writer.FormalFetchBeatReady %d cfi_wr_formal/u_writer.FormalQueueWindows %d cfi_wr_formal/u_writer.FormalQueueChained %d cfi_wr_formal/u_writer.FormalAwOrigin %d cfi_wr_formal/u_writer.FormalWOrigin %d cfi_wr_formal/u_writer.FormalFetchSplit %d cfi_wr_formal/u_writer.FormalFetchNear %d cfi_wr_formal/u_writer.FormalWBurstHeld %d cfi_wr_formal/u_writer.FormalWRegister %d cfi_wr_formal/u_writer.FormalInLineLegal %d cfi_wr_formal/u_writer.u_planner.FormalLinesLegal %d cfi_wr_formal/u_writer.u_planner.FormalLineQueuePointers %d cfi_wr_formal/u_writer.u_planner.FormalInflightBound %d cfi_wr_formal/u_writer.u_planner.FormalInflightCount %d
wchan: select -assert-count 17 t:$check r:FLAVOR=assert %i
progress: chformal -assert -remove t:$check r:FLAVOR=assert %i cfi_wr_formal/u_writer.FormalBurstStartProgress %d cfi_wr_formal/u_writer.FormalQueueWindows %d cfi_wr_formal/u_writer.FormalQueueChained %d cfi_wr_formal/u_writer.FormalAwOrigin %d cfi_wr_formal/u_writer.FormalWOrigin %d cfi_wr_formal/u_writer.FormalFetchSplit %d cfi_wr_formal/u_writer.FormalFetchNear %d cfi_wr_formal/u_writer.FormalWBurstHeld %d cfi_wr_formal/u_writer.FormalWRegister %d cfi_wr_formal/u_writer.FormalInLineLegal %d cfi_wr_formal/u_writer.u_planner.FormalLinesLegal %d cfi_wr_formal/u_writer.u_planner.FormalLineQueuePointers %d cfi_wr_formal/u_writer.u_planner.FormalInflightBound %d cfi_wr_formal/u_writer.u_planner.FormalInflightCount %d
progress: select -assert-count 14 t:$check r:FLAVOR=assert %i
order: chformal -assert -remove cfi_wr_formal/u_writer.* cfi_wr_formal/FormalCountsMatch
order: select -assert-count 4 t:$check r:FLAVOR=assert %i
data: chformal -assert -remove cfi_wr_formal/u_writer.* cfi_wr_formal/FormalCountsMatch
data: select -assert-count 3 t:$check r:FLAVOR=assert %i

[files]
rtl/cfi_assert.svh
rtl/cfi_pkg.sv
rtl/cfi_fifo.sv
rtl/cfi_skid.sv
rtl/cfi_sram_1r1w.sv
rtl/cfi_aw_planner.sv
rtl/cfi_axi_writer.sv
dv/formal/cfi_wr_formal.sv
