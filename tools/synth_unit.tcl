# words: output folder, unit module, thread count, and the file list when the unit is not the color-flow block's
set out [lindex $argv 0]
set unit [lindex $argv 1]
set threads [lindex $argv 2]
set list [lindex $argv 3]
if {$list eq ""} {
  set list rtl/cfi.f
}
file mkdir $out

# Units listed here are built for the clock of the constraints, as the whole clutter filter is. Under the
# fastest-netlist goal the correlator was still in technology mapping after 27 minutes.
set clocked_units {cfi_ecf_correlator}

source [file join [file dirname [info script]] synth_read.tcl]
cfi_read_design $unit $threads 1 $list
if {$unit in $clocked_units} {
  set_max_fanout 24 [current_design]
  set_layout_estimate -figures {aim 0.96}
  synthesize -effort high -profile -stages $out/stages
  report_estimate -path_count 4 > $out/estimate.rpt
} else {
  synthesize -effort high -goal speed -stages $out/stages
}

report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_memories > $out/memories.rpt
report_worst_slack -max > $out/timing.rpt
report_wns -max >> $out/timing.rpt
report_checks -path_delay max -path_count 5 > $out/paths.rpt
write_netlist $out/$unit.v
