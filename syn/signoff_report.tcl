# Worst slack of each corner and the port delays, for the layout summary

set reports $::env(REPORTS_DIR)

# Setup and hold by corner, every path group
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -format slack_only > $reports/6_slack_${corner}_setup.rpt
  report_checks -path_delay min -scenes $corner -format slack_only > $reports/6_slack_${corner}_hold.rpt
}

# Ports missing a minimum or a maximum delay, read back from the constraints
# the last step used
set constraints $reports/6_port_delays.sdc
write_sdc $constraints

set given [dict create]
set channel [open $constraints r]
while {[gets $channel line] >= 0} {
  if {![regexp {^set_(input|output)_delay .*-(min|max) .*\[get_ports \{([^\}]*)\}\]} $line -> \
    direction limit names]} {
    continue
  }
  foreach name $names {
    dict set given $direction,$limit,$name 1
  }
}
close $channel

set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}

set report [open $reports/6_port_delays.rpt w]
set counts [dict create input 0 output 0]
set missing {}
foreach {direction ports} [list input [all_inputs] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    if {$name in $clock_ports} {
      continue
    }
    dict incr counts $direction
    foreach limit {min max} {
      if {![dict exists $given $direction,$limit,$name]} {
        lappend missing "$direction $limit $name"
      }
    }
  }
}
puts $report "inputs [dict get $counts input]"
puts $report "outputs [dict get $counts output]"
puts $report "missing [llength $missing]"
foreach entry $missing {
  puts $report "missing $entry"
}
close $report
