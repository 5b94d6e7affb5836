# =============================================================================
# place_timing.tcl : two-corner timing of the placed small build
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
source $::env(HZ_ROOT)/syn/corner_slack.tcl
load_design $::env(HZ_TIMED_STEP).odb $::env(HZ_TIMED_STEP).sdc
estimate_parasitics -placement

# Worst setup and hold slack per corner
report_corner_slack

puts "=== worst paths"
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay min -group_path_count 5 -format end
report_checks -path_delay max -fields {fanout} -digits 1
puts "=== end"
