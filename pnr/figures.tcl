# Figures of the routed design for the layout report, one "name value" line
# each, after the flow's own extraction. Setup is timed on the slow libraries
# and hold on the fast ones.

set figures [open $::env(REPORTS_DIR)/6_figures.rpt w]

puts $figures "setup_wns [worst_slack -max]"
puts $figures "setup_tns [total_negative_slack -max]"
puts $figures "hold_wns [worst_slack -min]"
puts $figures "hold_tns [total_negative_slack -min]"

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

# Hold buffers carry the name prefix that repair gives them
set instances 0
set macros 0
set hold_buffers 0
set cell_area 0.0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  incr instances
  if {[$master isBlock]} {
    incr macros
  }
  if {[string match hold* [$instance getName]]} {
    incr hold_buffers
  }
  if {![$master isFiller]} {
    set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  }
}

puts $figures "core_area $core_area"
puts $figures "utilization [expr {100.0 * $cell_area / $core_area}]"
puts $figures "instances $instances"
puts $figures "macros $macros"
puts $figures "hold_buffers $hold_buffers"
close $figures
