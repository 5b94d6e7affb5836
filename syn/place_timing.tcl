# =============================================================================
# place_timing.tcl : two-corner timing of the placed small build
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(HZ_TIMED_STEP).odb $::env(HZ_TIMED_STEP).sdc
estimate_parasitics -placement

# Worst setup and hold slack per corner, with the clock as the step left it
foreach corner $::env(CORNERS) {
  puts "=== corner $corner"
  foreach {kind delay} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack] 0]
    if {$path == ""} {
      puts "$kind slack none"
    } else {
      puts "$kind slack [sta::format_time [$path slack] 1]"
    }
  }
}

puts "=== worst paths"
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay min -group_path_count 5 -format end
report_checks -path_delay max -fields {fanout} -digits 1
puts "=== end"
