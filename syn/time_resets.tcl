# Reset port delays, added before the clock tree is built. The reset comes
# from the synchronizer register of the top, so it arrives like any unit input.

set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0} {
  set clock_period [get_property [get_clocks clk_port] period]
  set_input_delay -max [expr {0.2 * $clock_period}] -clock clk_port $reset_ports
  set_input_delay -min 20 -clock clk_port $reset_ports
}
