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

# Instance path of a cell name, or of the part that two paths share. Trailing
# generate blocks count in the instance around them, and the top is empty.
proc instance_path {names} {
  while {[llength $names] > 0 && [string match g_* [lindex $names end]]} {
    set names [lrange $names 0 end-1]
  }
  return [join $names .]
}

proc shared_path {first second} {
  set first [split $first .]
  set second [split $second .]
  set index 0
  while {$index < [llength $first] && [lindex $first $index] eq [lindex $second $index]} {
    incr index
  }
  return [instance_path [lrange $first 0 [expr {$index - 1}]]]
}

# Standard cells, flip-flops and area by instance, one line each, after the
# count of all flip-flops. Registers and macros carry the path of their
# instance in their names, but gates get made-up ones. So a gate counts in the
# instance of the nearest registers and macros that read it, or in the one
# that holds them all where several are as near. A gate that no register
# reads counts with its nearest driver.
proc instance_totals {channel top} {
  foreach cell [get_cells -filter "is_memory == true || is_macro == true" *] {
    set macro($cell) 1
  }
  foreach cell [all_registers -cells] {
    set register($cell) 1
  }

  # Named cells, drivers and inputs
  set frontier {}
  set cells [get_cells *]
  foreach cell $cells {
    set name [get_full_name $cell]
    if {[string first . $name] > 0} {
      set owner($cell) [instance_path [lrange [split $name .] 0 end-1]]
      lappend frontier $cell
    }
    set nets {}
    set pins [$cell pin_iterator]
    while {[$pins has_next]} {
      set pin [$pins next]
      set net [$pin net]
      if {$net eq "" || $net eq "NULL"} {
        continue
      }
      if {[$pin is_driver]} {
        set driver($net) $cell
      } else {
        lappend nets $net
      }
    }
    $pins finish
    set inputs($cell) $nets
  }

  # Back from the readers, one level of gates at a time
  while {[llength $frontier] > 0} {
    set next {}
    foreach cell $frontier {
      foreach net $inputs($cell) {
        if {![info exists driver($net)]} {
          continue
        }
        set source $driver($net)
        if {[info exists owner($source)]} {
          continue
        }
        if {![info exists reach($source)]} {
          set reach($source) $owner($cell)
          lappend next $source
        } elseif {$reach($source) ne $owner($cell)} {
          set reach($source) [shared_path $reach($source) $owner($cell)]
        }
      }
    }
    foreach cell $next {
      set owner($cell) $reach($cell)
    }
    set frontier $next
  }

  # On from the drivers
  set left {}
  foreach cell $cells {
    if {![info exists owner($cell)]} {
      lappend left $cell
    }
  }
  set moved 1
  while {$moved} {
    set moved 0
    set still {}
    foreach cell $left {
      foreach net $inputs($cell) {
        if {[info exists driver($net)] && [info exists owner($driver($net))]} {
          set owner($cell) $owner($driver($net))
          set moved 1
          break
        }
      }
      if {![info exists owner($cell)]} {
        lappend still $cell
      }
    }
    set left $still
  }

  # Totals
  set flip_flops 0
  foreach cell $cells {
    if {[info exists macro($cell)]} {
      continue
    }
    set key $top
    if {[info exists owner($cell)] && $owner($cell) ne ""} {
      set key $owner($cell)
    }
    if {![info exists count($key)]} {
      set count($key) 0
      set flops($key) 0
      set area($key) 0.0
    }
    incr count($key)
    if {[info exists register($cell)]} {
      incr flops($key)
      incr flip_flops
    }
    set area($key) [expr {$area($key) + [get_property $cell area]}]
  }
  puts $channel "flip_flops $flip_flops"
  foreach key [lsort [array names count]] {
    puts $channel "instance $key $count($key) $flops($key) $area($key)"
  }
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

# Summary in plain words; the worst 20,000 endpoints are printed below it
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

# Totals by instance
set instances [open [file join $out_dir instances.txt] w]
instance_totals $instances gtm_top
close $instances

puts "SYNTH-PATHS-BEGIN"
report_checks -path_count 20000 -format end
puts "SYNTH-PATHS-END"
report_checks -path_count 3
report_estimate -path_count 4
report_cell_usage
report_memories
