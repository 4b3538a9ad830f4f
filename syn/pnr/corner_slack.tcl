# Slack and routing summary

set report_path $::env(REPORTS_DIR)/6_corner_slack.rpt
set report [open $report_path w]

# Write the worst setup and hold slack of each corner
foreach corner $::env(CORNERS) {
  puts $report [format "%s setup %.1f" $corner [sta::worst_slack -corner $corner -max]]
  puts $report [format "%s hold %.1f" $corner [sta::worst_slack -corner $corner -min]]
}

# Count the signal nets with two or more pins and those without a wire
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "nets routed $routed"
puts $report "nets unrouted $unrouted"
close $report
puts "corner_slack: wrote $report_path"
