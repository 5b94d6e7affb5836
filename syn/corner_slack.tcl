# =============================================================================
# corner_slack.tcl : worst setup and hold slack per corner
# =============================================================================

proc report_corner_slack {} {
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
}
