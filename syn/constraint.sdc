# tdr timing: one 400 MHz clock, closed at the slow corner

set clock_period 2500
set clock_port [get_ports clk_i]

create_clock -name clk -period $clock_period $clock_port
# Jitter counts against setup only, as hold is checked on one edge
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Port budgets
# Every unit port faces a neighbouring unit, so a fifth of the period is given
# to each side and a path that crosses a unit without a flop keeps three
# fifths. The earliest input change is the launching flop's own clock tree
# latency plus its clock-to-output delay, about 100 ps at the fast corner.
set input_delay_max [expr {0.2 * $clock_period}]
set input_delay_min 100
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min 0

set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_ni"} {
    lappend data_inputs $port
  }
}

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The reset reaches every flop and stays untimed until placement has buffered
# it. The layout flow adds its delays before the clock tree (time_resets.tcl).
