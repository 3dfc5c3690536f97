set report_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# worst slack per corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -corner $corner -$delay]
    puts $report_file [format "slack %s %s %.1f" $corner $check $slack]
  }
}
foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay min_max -fields {fanout} > $::env(REPORTS_DIR)/6_signoff_$corner.rpt
}
check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay -multiple_clock -no_clock \
  -loops > $::env(REPORTS_DIR)/6_check_setup.rpt
puts $report_file [format "reset_paths %d" [llength [find_timing_paths -from [get_ports rst_ni] -path_delay min_max]]]

# cells, area and macros
set block [ord::get_db_block]
set cells 0
set macros 0
set hold_buffers 0
set area 0.0
set physical_only [find_physical_only_masters]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if {$name in $physical_only || [string match {FILLER*} $name] || [string match {DECAP*} $name]
      || [string match {TAPCELL*} $name]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  if {[string match {hold*} [$inst getName]]} {
    incr hold_buffers
  }
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
puts $report_file "cells $cells"
puts $report_file "macros $macros"
puts $report_file "hold_buffers $hold_buffers"
puts $report_file [format "area %.1f" $area]

# signal nets without wires
set nets 0
set open_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $report_file "nets $nets"
puts $report_file "open_nets $open_nets"

# design rules of the routed layout
drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt -marker_name signoff
set category [$block findMarkerCategory signoff]
if {$category eq "NULL"} {
  puts $report_file "drc_violations unknown"
} else {
  puts $report_file "drc_violations [$category getMarkerCount]"
}
close $report_file
