# Synthesis of one module of the design on its own, as for the full flow but
# with its inner stages, for the equivalence check by parts. Arguments: output
# folder, SDC, source list, threads, top module, black boxes (one word, names
# parted by spaces), parameters (one word, NAME=VALUE parted by spaces), then
# Liberty files with the macros' last.
lassign $argv out_dir sdc file_list threads top boxes parameters
set libraries [lrange $argv 7 end]

foreach library $libraries {
  read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $library
}

# Sources, one or more to a line
set sources {}
set channel [open $file_list r]
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[string match "-*" $line] || [string match "+*" $line]} {
    error "$file_list: only sources are taken, not $line"
  }
  lappend sources {*}$line
}
close $channel

# Each box's ports are named by parameters, so that both sides of the check
# name them alike
set options [list -top $top -define GTM_MACROS -modules_apart -boxes_by_parameters]
foreach parameter $parameters {
  lappend options -parameter $parameter
}
foreach box $boxes {
  lappend options -blackbox $box
}
read_rtl {*}$options $sources
set_reset_inputs i_rst_n
set_thread_count $threads
link_design $top
read_sdc $sdc

set_layout_estimate -figures {pin_trees 16}
synthesize -effort 2 -goal speed -stages [file join $out_dir stages]
write_netlist [file join $out_dir $top.v]
puts "cells [llength [get_cells *]]"
