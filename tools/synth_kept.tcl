# synthesis of a block with its units kept, and its reports: the report folder, the top, the top's instances
# of the units (patterns), the effort and a borders file of an earlier run (empty for none)
proc cfi_synth_kept {out top units effort borders} {
  set options [list -effort $effort -profile]
  if {$borders ne ""} {
    lappend options -borders $borders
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
}
