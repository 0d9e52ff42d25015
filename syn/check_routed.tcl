# Lists signal nets that the detailed router left without wires

set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}

set report [open $::env(REPORTS_DIR)/5_route_unrouted.rpt w]
puts $report "unrouted [llength $unrouted]"
foreach name $unrouted {
  puts $report $name
}
close $report
