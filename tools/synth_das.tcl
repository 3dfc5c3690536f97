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
set options [list -effort $effort -profile]
if {[info exists ::env(SYNTH_DAS_BORDERS)]} {
  lappend options -borders $::env(SYNTH_DAS_BORDERS)
}
synthesize {*}$options

report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_memories > $out/memories.rpt
report_worst_slack -max > $out/timing.rpt
report_wns -max >> $out/timing.rpt
report_tns -max >> $out/timing.rpt
report_checks -path_delay max -group_path_count 2000 -slack_max 0 -format end >> $out/timing.rpt
report_checks -path_delay max -path_count 5 > $out/paths.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_cache > $out/cache.rpt
report_borders > $out/borders.txt
write_netlist $out/$top.v

# worst path ending in each unit, and worst path into it from another unit or a port, which passes a net of
# the top that the unit does not drive; cells of kept units are named u_unit/cell, the lanes together
set top_nets {}
foreach net [get_nets *] {
  if {[string first / [get_full_name $net]] < 0} {
    set driver ""
    foreach pin [get_pins -quiet -of_objects $net -filter {direction == output}] {
      set driver [get_full_name $pin]
    }
    lappend top_nets [list $net $driver]
  }
}
set unit_report [open $out/units.rpt w]
set between_report [open $out/between.rpt w]
close $unit_report
close $between_report
foreach unit $units {
  set ends [get_pins -quiet -hierarchical $unit/*/D]
  foreach macro [get_cells -quiet -hierarchical -filter is_macro $unit/*] {
    foreach pin [get_pins -quiet -of_objects $macro -filter {direction == input}] {
      if {![get_property $pin is_clock]} {
        lappend ends $pin
      }
    }
  }
  set inward {}
  foreach entry $top_nets {
    if {![string match $unit/* [lindex $entry 1]]} {
      lappend inward [lindex $entry 0]
    }
  }
  set unit_report [open $out/units.rpt a]
  puts $unit_report "unit [string map {\\ {}} $unit], [llength $ends] ends"
  close $unit_report
  report_checks -path_delay max -to $ends >> $out/units.rpt
  set between_report [open $out/between.rpt a]
  puts $between_report "into [string map {\\ {}} $unit]"
  close $between_report
  report_checks -path_delay max -through $inward -to $ends >> $out/between.rpt
}
