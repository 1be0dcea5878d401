# Synthesis of one build at the slow corner, with the summary that the report
# reader takes. Arguments: output folder, SDC, file list, threads, then
# Liberty files with the macros' last.
lassign $argv out_dir sdc file_list threads
set libraries [lrange $argv 4 end]

foreach library $libraries {
  read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $library
}

# File list: sources, -f lists and -G parameters
proc read_list {path} {
  set words {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    lappend words {*}$line
  }
  close $channel
  set sources {}
  set parameters {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      lassign [read_list [lindex $words $index]] more_sources more_parameters
      lappend sources {*}$more_sources
      lappend parameters {*}$more_parameters
    } elseif {[string match "-G*" $word]} {
      lappend parameters [string range $word 2 end]
    } else {
      lappend sources $word
    }
  }
  return [list $sources $parameters]
}

lassign [read_list $file_list] sources parameters
set options [list -top gtm_top -define GTM_MACROS]
foreach parameter $parameters {
  lappend options -parameter $parameter
}
read_rtl {*}$options $sources
set_reset_inputs i_rst_n
set_thread_count $threads
link_design gtm_top
read_sdc $sdc

# Buffer trees for nets that reach many macro tiles, which are otherwise left
# to layout and would be timed unbuffered
set_layout_estimate -figures {pin_trees 16}
# Inner stages for the equivalence checker, where the caller asks for them
set stages {}
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  set stages [list -stages $::env(SYNTH_STAGES)]
}
synthesize -effort 2 -goal speed {*}$stages
write_netlist [file join $out_dir gtm_top.v]

# Summary in plain words; the worst thousand endpoints are printed below it
set summary [open [file join $out_dir summary.txt] w]
puts $summary "worst_slack [worst_slack -max]"
puts $summary "total_negative_slack [total_negative_slack -max]"
set cells [get_cells *]
set area 0.0
foreach cell $cells {
  set area [expr {$area + [get_property $cell area]}]
}
puts $summary "cells [llength $cells]"
puts $summary "area $area"
foreach cell [get_cells -filter "is_memory == true || is_macro == true" *] {
  puts $summary "macro [get_property $cell ref_name] [get_full_name $cell]"
}
close $summary

puts "SYNTH-PATHS-BEGIN"
report_checks -path_count 1000 -format end
puts "SYNTH-PATHS-END"
report_checks -path_count 3
report_estimate -path_count 4
report_cell_usage
report_memories
