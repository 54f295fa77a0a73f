# gatesyn tools/layout_synth.tcl OUT_DIR
# synthesis of the reduced configuration for layout, equivalence and netlist
# simulation; LAYOUT_TOP names the unit (klt_top for the whole block)

set out_dir [file normalize [lindex $argv 0]]
set top $::env(LAYOUT_TOP)
set threads 4
if {[info exists ::env(SYNTH_THREADS)]} {
  set threads $::env(SYNTH_THREADS)
}
file mkdir $out_dir

source tools/synth_inputs.tcl

# units below the top take the reduced configuration as a parameter, since
# their own default is the full size
set read_args [list -define KLT_REDUCED -define KLT_RAM_MACROS -top $top]
if {$top ne "klt_top"} {
  lappend read_args -parameter Cfg=klt_pkg::KltCfgReduced
}

# LAYOUT_BLACKBOX keeps units as boxes, for a proof of the logic between them
if {[info exists ::env(LAYOUT_BLACKBOX)]} {
  foreach box $::env(LAYOUT_BLACKBOX) {
    lappend read_args -blackbox $box
  }
  lappend read_args -boxes_by_parameters
}
read_rtl {*}$read_args $sources

# registers keep their polarity, so the equivalence check pairs them one to one
set_design_rules -same_polarity
set_memory_limit 65536
link_design $top
read_sdc syn/layout/klt_layout.sdc
set_thread_count $threads

file mkdir $out_dir/ref
write_reference -findings $out_dir/ref/findings.txt $out_dir/ref/$top.v
synthesize -stages $out_dir/stages
file mkdir $out_dir/net
write_netlist $out_dir/net/$top.v

# figures
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 20 -format end > $out_dir/endpoints.txt
report_checks > $out_dir/worst_path.txt

set tiles 0
set usage [open $out_dir/cells.txt]
foreach line [split [read $usage] "\n"] {
  foreach macro $macros {
    if {[regexp "^\\s*(\\d+)\\s+\\S+\\s+$macro\\s*$" $line -> count]} {
      incr tiles $count
    }
  }
}
close $usage

set summary [open $out_dir/summary.txt w]
puts $summary "top $top"
puts $summary "cells [llength [get_cells *]]"
puts $summary "macros $tiles"
puts $summary "worst slack (ps) [worst_slack -max]"
puts $summary "total negative slack (ps) [total_negative_slack -max]"
close $summary
