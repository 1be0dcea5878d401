# Figures of the layout for the report, one "name value" line each, after the
# flow's own extraction. GTM_FIGURES names the file where a step other than
# the last writes them.

set name 6_figures.rpt
if {[info exists ::env(GTM_FIGURES)] && $::env(GTM_FIGURES) ne ""} {
  set name $::env(GTM_FIGURES)
}
set figures [open $::env(REPORTS_DIR)/$name w]

# Slacks of each corner. A corner that is missing is an error here, and one
# without constrained paths gives no finite slack, which the report refuses.
foreach {corner scene} {slow WC fast BC} {
  if {[llength [get_scenes $scene]] != 1} {
    error "no timing scene $scene for the $corner corner"
  }
  puts $figures "setup_wns_$corner [worst_slack -max -scene $scene]"
  puts $figures "setup_tns_$corner [total_negative_slack -max -scene $scene]"
  puts $figures "hold_wns_$corner [worst_slack -min -scene $scene]"
  puts $figures "hold_tns_$corner [total_negative_slack -min -scene $scene]"
}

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

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

puts $figures "core_area $core_area"
puts $figures "utilization [expr {100.0 * $cell_area / $core_area}]"
puts $figures "instances $instances"
puts $figures "macros $macros"
puts $figures "hold_buffers $hold_buffers"
puts $figures "unrouted_nets $unrouted"
close $figures
