# slow-corner libraries and the design's file list, shared by the synthesis scripts

# slow corner and regular threshold voltage, with the macro libraries last
# because the first library sets the time unit
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {
  AO_RVT_SS_nldm_211120.lib.gz
  INVBUF_RVT_SS_nldm_220122.lib.gz
  OA_RVT_SS_nldm_211120.lib.gz
  SEQ_RVT_SS_nldm_220123.lib
  SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
set macros {fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# the design as listed in rtl/klt.f
set sources {}
set list_file [open rtl/klt.f]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && [string index $line 0] ne "#"} {
    lappend sources $line
  }
}
close $list_file
