# Slack per corner and unrouted nets of a routed unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Time with the parasitics extracted by the final report
read_spef $::env(RESULTS_DIR)/6_final.spef

foreach corner $::env(CORNERS) {
  puts [format "corner %s setup %.1f hold %.1f" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]]
}

# Print the worst setup and hold path of each corner
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -fields {fanout cap slew} -digits 1
  report_checks -path_delay min -corner $corner -fields {fanout cap slew} -digits 1
}

# Count the signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "unrouted nets $unrouted"
