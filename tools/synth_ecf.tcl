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
set options [list -effort $effort -profile]
if {[info exists ::env(SYNTH_ECF_BORDERS)]} {
  lappend options -borders $::env(SYNTH_ECF_BORDERS)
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
# the top that the unit does not drive; cells of kept units are named u_unit/cell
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
  puts $unit_report "unit $unit, [llength $ends] ends"
  close $unit_report
  report_checks -path_delay max -to $ends >> $out/units.rpt
  set between_report [open $out/between.rpt a]
  puts $between_report "into $unit"
  close $between_report
  report_checks -path_delay max -through $inward -to $ends >> $out/between.rpt
}
