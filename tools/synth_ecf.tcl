# words: output folder and thread count
set out [lindex $argv 0]
set threads [lindex $argv 1]
set top cfi_ecf_top
set list rtl/ecf.f
file mkdir $out

# Each unit, the solver's lane and the Jacobi unit are kept and each is built once, for the clock of the
# constraints. Flat under -goal speed the block had no end in sight: that goal frees the period, and a flat
# design maps every copy of a repeated module in place. SYNTH_ECF_EFFORT and SYNTH_ECF_BORDERS (a borders file of
# an earlier run) are for trials only.
set units {u_ctrl u_ingest u_corner_turn u_correlator u_block_store u_solver u_filter u_output}
set kept {
  cfi_ecf_ctrl cfi_ecf_ingest cfi_ecf_corner_turn cfi_ecf_correlator cfi_ecf_block_store cfi_ecf_solver
  cfi_ecf_filter cfi_ecf_output cfi_ecf_sv_lane cfi_ecf_jacobi
}
set effort [expr {[info exists ::env(SYNTH_ECF_EFFORT)] ? $::env(SYNTH_ECF_EFFORT) : "high"}]

source [file join [file dirname [info script]] synth_read.tcl]
cfi_read_design $top $threads 0 $list {
  set_keep_hierarchy -ports {*}$kept
  set_build_cache build/synth_ecf_cache
}
# A fan-out limit has synthesis build the trees of wide nets itself. The netlist timed as written, with longer
# wires and no repair, ran up to 350 ps behind the estimate on the solver lanes' adders at an aim of 96 % of
# the period, so the aim is 78 %; at 85 % the correlator and filter met as written and the lanes did not.
set_max_fanout 24 [current_design]
set_layout_estimate -figures {aim 0.78}
set borders [expr {[info exists ::env(SYNTH_ECF_BORDERS)] ? $::env(SYNTH_ECF_BORDERS) : ""}]
source [file join [file dirname [info script]] synth_kept.tcl]
cfi_synth_kept $out $top $units $effort $borders
