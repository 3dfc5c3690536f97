# words: output folder, thread count; the color-flow block, flat
set out [lindex $argv 0]
set threads [lindex $argv 1]
set top cfi_top
set list rtl/cfi.f
file mkdir $out

source [file join [file dirname [info script]] synth_read.tcl]
cfi_read_design $top $threads 0 $list
synthesize -effort high -goal speed

report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_memories > $out/memories.rpt
report_worst_slack -max > $out/timing.rpt
report_wns -max >> $out/timing.rpt
report_tns -max >> $out/timing.rpt
report_wns -min >> $out/timing.rpt
report_checks -path_delay max -group_path_count 2000 -slack_max 0 -format end >> $out/timing.rpt
report_checks -path_delay max -path_count 5 > $out/paths.rpt

# worst path ending in each unit
set units {u_ctrl u_ingest u_corner_turn u_wall_filter u_autocorr u_spatial_avg u_estimator u_postproc u_axi_writer}
set unit_report [open $out/units.rpt w]
close $unit_report
foreach unit $units {
  set unit_report [open $out/units.rpt a]
  puts $unit_report "unit $unit"
  close $unit_report
  report_checks -path_delay max -to [get_pins -hierarchical $unit.*/D] -format end >> $out/units.rpt
}
write_netlist $out/$top.v
