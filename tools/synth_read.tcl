# reads the slow-corner libraries, the RTL of the given file list with the given top, and the constraints;
# settings that must come before the design is linked are given as a script in the last word
proc cfi_read_design {top threads read_lefs {list rtl/cfi.f} {before_link {}}} {
  set platform $::env(FLOW_HOME)/platforms/asap7
  set nldm $platform/lib/NLDM
  set macros {fakeram7_2048x39 fakeram7_256x256 fakeregfile_64x64}
  set libs [list \
    $nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $nldm/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $nldm/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $nldm/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $nldm/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
  foreach macro $macros {
    lappend libs $nldm/$macro.lib
  }

  set_thread_count $threads
  foreach lib $libs {
    read_liberty $lib
  }
  if {$read_lefs} {
    read_lef $platform/lef/asap7_tech_1x_201209.lef
    read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
    foreach macro $macros {
      read_lef $platform/lef/$macro.lef
    }
  }
  set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

  set sources {}
  set list_file [open $list]
  foreach line [split [read $list_file] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "+incdir*" $line]} {
      continue
    }
    lappend sources $line
  }
  close $list_file

  read_rtl -top $top -include rtl {*}$sources
  set_design_rules -same_polarity
  uplevel 1 $before_link
  read_sdc syn/cfi.sdc
}
