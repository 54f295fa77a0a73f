set report [open $::env(REPORTS_DIR)/signoff.rpt w]

foreach corner $::env(CORNERS) {
  puts $report "setup $corner [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner]"
  puts $report "hold $corner [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]"
}

# area and utilization
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_area [expr {[$core dx] * [$core dy]}]
set cell_area 0
set macros 0
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]]} {
    continue
  }
  set area [expr {[$master getWidth] * [$master getHeight]}]
  set cell_area [expr {$cell_area + $area}]
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}
set units [expr {[$block getDbUnitsPerMicron] ** 2}]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.1f" [expr {double($cell_area) / $units}]]
puts $report [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]

# signal nets with two or more pins and no wire
set open_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $report "unrouted $open_nets"

close $report

# worst endpoints for the unit owners
set paths $::env(REPORTS_DIR)/signoff_paths.rpt
report_checks -path_delay max -corner WC -group_path_count 20 -format end > $paths
report_checks -path_delay min -corner BC -group_path_count 20 -format end >> $paths
report_checks -path_delay max -corner WC >> $paths
report_checks -path_delay min -corner BC >> $paths
