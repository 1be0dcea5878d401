# Slow and fast corners, each in a mode of its own, and the platform's wire
# values. Every step sources this after it has read its constraints.

# Each corner gets its own copy of the constraints, so that the virtual clock
# of the port delays can take the tree arrival of that corner. In the flow's
# corners both share one mode, and one latency of the port clock then serves
# two trees about 300 ps apart.
if {[llength [get_modes]] < 2} {
  set slow_libraries $::env(LIB_FILES)
  set fast_libraries [concat $::env(GTM_FAST_LIB_FILES) $::env(ADDITIONAL_LIBS)]
  foreach library $::env(GTM_FAST_LIB_FILES) {
    read_liberty $library
  }

  # The first new mode replaces the default one and drops its constraints,
  # so they are written out first
  set constraints $::env(OBJECTS_DIR)/corner_modes.sdc
  write_sdc $constraints
  read_sdc -mode slow $constraints
  read_sdc -mode fast $constraints
  define_scene WC -mode slow -liberty $slow_libraries
  define_scene BC -mode fast -liberty $fast_libraries

  # The flow's reports name the corners from CORNERS, which has to stay unset
  # while the flow reads the libraries
  set ::env(CORNERS) {WC BC}
}

source $::env(PLATFORM_DIR)/setRC.tcl
