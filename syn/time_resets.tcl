# Reset port delays, added before the clock tree is built

set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0} {
  set clock_period [get_property [get_clocks clk] period]
  set_input_delay -max [expr {0.2 * $clock_period}] -clock clk $reset_ports
  set_input_delay -min 100 -clock clk $reset_ports
}
