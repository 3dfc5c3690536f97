# words: output folder, unit module, thread count, and the file list when the unit is not the color-flow block's
set out [lindex $argv 0]
set unit [lindex $argv 1]
set threads [lindex $argv 2]
set list [lindex $argv 3]
if {$list eq ""} {
  set list rtl/cfi.f
}
file mkdir $out

source [file join [file dirname [info script]] synth_read.tcl]
cfi_read_design $unit $threads 1 $list
synthesize -effort high -goal speed -stages $out/stages

report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_memories > $out/memories.rpt
report_worst_slack -max > $out/timing.rpt
report_wns -max >> $out/timing.rpt
report_checks -path_delay max -path_count 5 > $out/paths.rpt
write_netlist $out/$unit.v
