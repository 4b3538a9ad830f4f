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

# Write the worst setup slack of the paths from and to the ports, which the
# port budgets of the SDC govern. A search frees the paths of the one before,
# so each is read at once.
set port_report_path $::env(REPORTS_DIR)/6_port_slack.rpt
set port_report [open $port_report_path w]
foreach corner $::env(CORNERS) {
  foreach kind {input output} {
    if {$kind eq "input"} {
      set ends [find_timing_paths -from [all_inputs -no_clocks] -path_delay max -corner $corner \
        -sort_by_slack]
    } else {
      set ends [find_timing_paths -to [all_outputs] -path_delay max -corner $corner -sort_by_slack]
    }
    if {[llength $ends] == 0} {
      puts $port_report "$corner $kind setup none"
    } else {
      set worst [lindex $ends 0]
      puts $port_report [format "%s %s setup %s %s" $corner $kind \
        [sta::format_time [$worst slack] 1] [get_full_name [[$worst path] pin]]]
    }
  }
}
close $port_report
puts "corner_slack: wrote $port_report_path"

# Write the worst setup slack through the ports of each link budget of the
# unit, from the link table that the SDC applied
source [file join [file dirname [info script]] links.tcl]
set link_report_path $::env(REPORTS_DIR)/6_link_slack.rpt
set link_report [open $link_report_path w]
foreach entry [unit_link_ports $::env(DESIGN_NAME)] {
  lassign $entry direction port time
  set objects [link_port_objects $direction $port]
  foreach corner $::env(CORNERS) {
    if {$direction eq "output"} {
      set ends [find_timing_paths -to $objects -path_delay max -corner $corner -sort_by_slack]
    } else {
      set ends [find_timing_paths -from $objects -path_delay max -corner $corner -sort_by_slack]
    }
    if {[llength $ends] == 0} {
      error "corner_slack: no path through the $direction ports $port"
    }
    set worst [lindex $ends 0]
    puts $link_report [format "%s %s %s %d setup %s" $corner $direction $port $time \
      [sta::format_time [$worst slack] 1]]
  }
}
close $link_report
puts "corner_slack: wrote $link_report_path"
