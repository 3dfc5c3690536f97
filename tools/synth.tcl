# words: output folder, thread count
set out [lindex $argv 0]
set threads [lindex $argv 1]
file mkdir $out

set nldm $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [list \
  $nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $nldm/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $nldm/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $nldm/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $nldm/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
foreach macro {fakeram7_2048x39 fakeram7_256x256 fakeregfile_64x64} {
  lappend libs $nldm/$macro.lib
}

set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set sources {}
set list_file [open rtl/cfi.f]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "+incdir*" $line]} {
    continue
  }
  lappend sources $line
}
close $list_file

read_rtl -top cfi_top -include rtl {*}$sources
set_design_rules -same_polarity
read_sdc syn/cfi.sdc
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
write_netlist $out/cfi_top.v
