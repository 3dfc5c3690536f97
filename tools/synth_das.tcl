# words: output folder and thread count
set out [lindex $argv 0]
set threads [lindex $argv 1]
set top cfi_das_top
set list rtl/das.f
file mkdir $out

# Each unit is kept, and the 32 lanes, which take their index as a port, are one module built once. A flat
# run mapped every lane where it stands and was stopped in mapping. SYNTH_DAS_EFFORT and SYNTH_DAS_BORDERS (a
# borders file of an earlier run) are for trials only.
set units [list u_ctrl u_ingest u_linegen {gen_lane\[*\].u_lane} u_sum u_output]
set kept {cfi_das_ctrl cfi_das_ingest cfi_das_linegen cfi_das_lane cfi_das_sum cfi_das_output}
set effort [expr {[info exists ::env(SYNTH_DAS_EFFORT)] ? $::env(SYNTH_DAS_EFFORT) : "high"}]

source [file join [file dirname [info script]] synth_read.tcl]
cfi_read_design $top $threads 0 $list {
  set_keep_hierarchy -ports {*}$kept
  set_build_cache build/synth_das_cache
}
# Synthesis builds the trees of wide nets under the fan-out limit. The aim of 80 % of the period leaves room for
# the netlist as written, whose unbuffered operand nets of the line generator's products cost up to 300 ps more
# than the estimate. On earlier RTL 0.75 gave the same netlist, and a limit of 8 or an aim of 0.96 missed by
# the estimate.
set_max_fanout 16 [current_design]
set_layout_estimate -figures {aim 0.80}
set borders [expr {[info exists ::env(SYNTH_DAS_BORDERS)] ? $::env(SYNTH_DAS_BORDERS) : ""}]
source [file join [file dirname [info script]] synth_kept.tcl]
cfi_synth_kept $out $top $units $effort $borders
