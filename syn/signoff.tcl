# =============================================================================
# signoff.tcl : routing and two-corner timing of the final layout
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
source $::env(HZ_ROOT)/syn/corner_slack.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "=== error"
  puts "missing $spef"
  exit 1
}
read_spef $spef

# Signal nets with two or more pins must carry wires
puts "=== routing"
set checked 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  set type [$net getSigType]
  if {$type == "POWER" || $type == "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr checked
  if {[$net getWire] == "NULL"} {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
puts "nets checked $checked"
puts "nets unrouted $unrouted"

# Worst setup and hold slack per corner
report_corner_slack
puts "=== end"
