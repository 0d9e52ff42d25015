# tdr timing: one 400 MHz clock, closed at the slow corner

set clock_period 2500
set clock_port [get_ports clk_i]

create_clock -name clk -period $clock_period $clock_port
# Jitter counts against setup only, as hold is checked on one edge
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Unit ports
create_clock -name clk_port -period $clock_period
set_clock_uncertainty -setup 50 [get_clocks clk_port]
set_clock_uncertainty -hold 10 [get_clocks clk_port]

# Port budgets
#
# Synthesis and layout take one unit at a time, so a path from one unit to the
# next is checked in two pieces, and the two budgets of each boundary must add
# up to the period. We give every unit port an arrival time. The receiving unit
# takes it as its input delay, and the driving unit as an output delay of the
# rest of the period, so its output must arrive by then.
#
# Unit ports are timed on the virtual clock clk_port. Synthesis counts port
# delays on a virtual clock from the edge at the registers, so the arrival is
# a share of the period after the registers' clock. Most ports arrive at
# 0.2 T, which in practice means an output straight from a register. Once the
# clock tree is built, layout times the ports from the edge at the unit's
# clock pin instead, and the tree has to fit a budget, the same in every unit
# (syn/clock_tree.tcl). The maximum delays then count from the budget, so a
# port arrives by the budget plus its share after the edge on both sides of a
# boundary. A unit with a deeper tree spends its own output share, and a
# shallower receiver gets less of the period. Synthesis sees the same boundary
# wherever a unit's tree takes exactly the budget. The budget is not a latency
# of clk_port, because the timer would then also delay the clock that captures
# an output's hold check.
#
# Hold is checked from the edge at the clock pin. The earliest change is
# 100 ps after it (the launching flop's clock tree latency and clock-to-output
# delay at the fast corner), so inputs take a minimum delay of 100 ps and
# outputs one of -100 ps.
#
# A few ports cannot come from a register without changing what they carry,
# and take other shares:
#   csr's requests to mon and cdc (0.3 T) pass the APB address and data on
#   from the pins, and the table write merges cdc's entry with the write data.
#   mon's answer to csr (0.5 T) comes from the capture RAM's read port through
#   the lane select, and csr only passes it to PRDATA.
#   ctl's cfg_load_o and cfg_force_o arrive early (0.16 T), because the top
#   ORs them into cfg_load_i of fe and tr, which leaves the gate 50 ps after
#   the clock uncertainty.
#
# The ports of tdr_top face the chip's neighbours (ADC lanes, framer reports,
# APB master, FEC stream, synthesizer, LO and interrupt) and are timed on clk
# from its source, tree included. Their inputs arrive by 0.2 T and hold for
# 100 ps, and their outputs must arrive by 0.8 T and hold for 0 ps. A unit
# port wired straight to a top port keeps that budget in the unit's own run.
set unit_share 0.2
set unit_min 100

# Clock tree budget of every unit, zero before the tree is built
# (clock_tree.tcl sets it and reads this file again)
set tree_budget 0
if {[info exists ::tdr_tree_budget]} {
  set tree_budget $::tdr_tree_budget
}

set chip_input_max [expr {0.2 * $clock_period}]
set chip_input_min 100
set chip_output_max [expr {0.2 * $clock_period}]
set chip_output_min 0

# Arrival shares that differ from the default, by unit and port
set port_shares [dict create \
  tdr_csr {mon_req_o 0.3 cdc_req_o 0.3 mon_rsp_i 0.5} \
  tdr_mon {req_i 0.3 rsp_o 0.5} \
  tdr_cdc {req_i 0.3} \
  tdr_ctl {cfg_load_o 0.16 cfg_force_o 0.16}]

# Unit ports wired straight to a top port
set chip_ports [dict create \
  tdr_fe {xi_i xq_i yi_i yq_i} \
  tdr_tr {synth_word_o} \
  tdr_foe {lo_offset_o} \
  tdr_dif {axis_valid_o axis_data_o axis_user_o} \
  tdr_ctl {frame_valid_i frame_number_i frame_lane_i} \
  tdr_csr {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i \
    prdata_o pready_o pslverr_o irq_o}]

# Synthesis returns the design itself, the timer its name
set design [current_design]
if {![catch {get_name $design} name]} {
  set design $name
}

proc design_entry {table design} {
  if {[dict exists $table $design]} {
    return [dict get $table $design]
  }
  return {}
}

proc base_name {port} {
  regsub {\[.*$} [get_name $port] {} base
  return $base
}

set design_shares [design_entry $port_shares $design]
set design_chip_ports [design_entry $chip_ports $design]

# Group the unit ports by their arrival share
proc add_port {groups_name share port} {
  upvar $groups_name groups
  dict lappend groups $share $port
}

set chip_inputs {}
set chip_outputs {}
set unit_inputs [dict create]
set unit_outputs [dict create]
foreach port [all_inputs -no_clocks] {
  set base [base_name $port]
  if {$base eq "rst_ni"} {
    continue
  }
  if {$design eq "tdr_top" || $base in $design_chip_ports} {
    lappend chip_inputs $port
  } elseif {[dict exists $design_shares $base]} {
    add_port unit_inputs [dict get $design_shares $base] $port
  } else {
    add_port unit_inputs $unit_share $port
  }
}
foreach port [all_outputs] {
  set base [base_name $port]
  if {$design eq "tdr_top" || $base in $design_chip_ports} {
    lappend chip_outputs $port
  } elseif {[dict exists $design_shares $base]} {
    add_port unit_outputs [dict get $design_shares $base] $port
  } else {
    add_port unit_outputs $unit_share $port
  }
}

if {[llength $chip_inputs] > 0} {
  set_input_delay -max $chip_input_max -clock clk $chip_inputs
  set_input_delay -min $chip_input_min -clock clk $chip_inputs
}
if {[llength $chip_outputs] > 0} {
  set_output_delay -max $chip_output_max -clock clk $chip_outputs
  set_output_delay -min $chip_output_min -clock clk $chip_outputs
}
dict for {share ports} $unit_inputs {
  set_input_delay -max [expr {$share * $clock_period + $tree_budget}] -clock clk_port $ports
  set_input_delay -min $unit_min -clock clk_port $ports
}
dict for {share ports} $unit_outputs {
  set_output_delay -max [expr {(1.0 - $share) * $clock_period - $tree_budget}] -clock clk_port $ports
  set_output_delay -min [expr {-$unit_min}] -clock clk_port $ports
}

# csr's build parameters are tied to constants in the top, so no path starts
# there
if {$design eq "tdr_csr"} {
  set_false_path -from [get_ports {sym_per_clk_i* total_latency_i*}]
}

# The top's own logic between units (the tag delay after tr, the gate into
# cfg_load_i and the delay of cpe's joint turn to dif) is timed in the top's
# run against the same arrivals, where the units are black boxes. A pin that
# the build lacks is passed over.
set top_sources {
  u_ctl tdr_ctl {cfg_load_o cfg_force_o}
  u_tr tdr_tr {x_o y_o erase_o}
  u_cpe tdr_cpe {turn_o}
}
set top_sinks {
  u_fe tdr_fe {cfg_load_i}
  u_tr tdr_tr {cfg_load_i}
  u_eq tdr_eq {x_i y_i erase_i}
  u_dif tdr_dif {turn_i}
}

# The reset from the top's synchronizer reaches every unit as a unit input does
set reset_sinks {u_fe u_cdc u_tr u_eq u_pal u_foe u_cpe u_det u_dif u_ctl u_mon u_csr}

proc box_pins {instance ports} {
  set cell [get_cells -quiet $instance]
  if {[llength $cell] == 0 || [get_property $cell is_hierarchical]} {
    return {}
  }
  set pins {}
  foreach port $ports {
    # The name alone or its bits
    set pins [concat $pins [get_pins -quiet "$instance/${port}*"]]
  }
  return $pins
}

proc port_share {table unit port default} {
  if {[dict exists $table $unit] && [dict exists [dict get $table $unit] $port]} {
    return [dict get [dict get $table $unit] $port]
  }
  return $default
}

if {$design eq "tdr_top"} {
  foreach {instance unit ports} $top_sources {
    foreach port $ports {
      set pins [box_pins $instance $port]
      if {[llength $pins] > 0} {
        set share [port_share $port_shares $unit $port $unit_share]
        set_input_delay -max [expr {$share * $clock_period}] -clock clk_port $pins
        set_input_delay -min $unit_min -clock clk_port $pins
      }
    }
  }
  foreach instance $reset_sinks {
    set pins [box_pins $instance rst_ni]
    if {[llength $pins] > 0} {
      set_output_delay -max [expr {(1.0 - $unit_share) * $clock_period}] -clock clk_port $pins
      set_output_delay -min [expr {-$unit_min}] -clock clk_port $pins
    }
  }
  foreach {instance unit ports} $top_sinks {
    foreach port $ports {
      set pins [box_pins $instance $port]
      if {[llength $pins] > 0} {
        set share [port_share $port_shares $unit $port $unit_share]
        set_output_delay -max [expr {(1.0 - $share) * $clock_period}] -clock clk_port $pins
        set_output_delay -min [expr {-$unit_min}] -clock clk_port $pins
      }
    }
  }
}

set data_inputs $chip_inputs
dict for {share ports} $unit_inputs {
  set data_inputs [concat $data_inputs $ports]
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The reset reaches every flop and stays untimed until placement has buffered
# it. The layout flow adds its delays before the clock tree (clock_tree.tcl).
