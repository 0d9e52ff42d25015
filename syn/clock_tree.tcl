# Port budgets and reset before the clock tree is built

# Every unit's clock tree is budgeted at 400 ps at the slow corner, about the
# depth of the largest units' trees. From here on the unit ports count their
# maximum delays from the edge at the clock pin, so the constraints are read
# again with the budget.
set ::tdr_tree_budget 400
read_sdc [file join [file dirname [info script]] constraint.sdc]

# The reset comes from the synchronizer register of the top, so it arrives
# like any unit input. It stays untimed until placement has buffered it.
set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0} {
  set clock_period [get_property [get_clocks clk_port] period]
  set_input_delay -max [expr {0.2 * $clock_period + $::tdr_tree_budget}] -clock clk_port $reset_ports
  set_input_delay -min 100 -clock clk_port $reset_ports
}
