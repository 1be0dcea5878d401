# Figures of the routed design for the layout report, one "name value" line
# each, after the flow's own extraction

set figures [open $::env(REPORTS_DIR)/6_figures.rpt w]

foreach corner $::env(CORNERS) {
  puts $figures "setup_wns_$corner [worst_slack -corner $corner -max]"
  puts $figures "setup_tns_$corner [total_negative_slack -corner $corner -max]"
  puts $figures "hold_wns_$corner [worst_slack -corner $corner -min]"
}

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

set instances 0
set macros 0
set cell_area 0.0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  incr instances
  if {[$master isBlock]} {
    incr macros
  }
  if {![$master isFiller]} {
    set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  }
}

puts $figures "core_area $core_area"
puts $figures "utilization [expr {100.0 * $cell_area / $core_area}]"
puts $figures "instances $instances"
puts $figures "macros $macros"
close $figures
