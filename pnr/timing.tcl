# Wire values of the platform, and the fast libraries for early delays, so
# that every step times setup on the slow libraries and hold on the fast ones
source $::env(PLATFORM_DIR)/setRC.tcl

if {![info exists ::gtm_fast_libraries]} {
  foreach library $::env(GTM_FAST_LIB_FILES) {
    read_liberty -min $library
  }
  set ::gtm_fast_libraries 1
}

# Early paths, the clock's as well, take the fast libraries alone
set_operating_conditions -analysis_type bc_wc
