# gatesyn script behind make synth, synth-units and pnr

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# Read a Verilator-style file list: one word a line, // comments, ${VAR} from
# the environment, +incdir+ folders.
proc read_file_list {path} {
  set sources {}
  set includes {}
  set channel [open $path r]
  while {[gets $channel line] >= 0} {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    while {[regexp {\$\{([A-Za-z_][A-Za-z0-9_]*)\}} $line match name]} {
      set line [string map [list $match $::env($name)] $line]
    }
    if {[string match {+incdir+*} $line]} {
      lappend includes [string range $line 8 end]
    } else {
      lappend sources $line
    }
  }
  close $channel
  return [list $sources $includes]
}

set top $::env(TDR_TOP)
set out $::env(TDR_OUT)
file mkdir $out

set_thread_count [env_or TDR_THREADS 2]

foreach lib $::env(TDR_LIBS) {
  read_liberty $lib
}
# Macros last, because the first library sets the time unit
foreach lib [env_or TDR_MACRO_LIBS {}] {
  read_liberty $lib
}

set_dont_use [env_or TDR_DONT_USE {}]

lassign [read_file_list $::env(TDR_FILE_LIST)] sources includes
set read_options [list -top $top]
foreach folder $includes {
  lappend read_options -include $folder
}
foreach param [env_or TDR_PARAMS {}] {
  lappend read_options -parameter $param
}
foreach module [env_or TDR_BLACKBOXES {}] {
  lappend read_options -blackbox $module
}
read_rtl {*}$read_options $sources

# Kept modules are built once for all their places, which saves time and
# memory where lanes repeat the same modules
set keep [concat [env_or TDR_KEEP {}] [env_or TDR_KEEP_MODULES {}]]
if {[env_or TDR_KEEP_ALL 0]} {
  set_keep_hierarchy -all -ports
} elseif {$keep ne ""} {
  set_keep_hierarchy -ports {*}$keep
}
set_flatten_separator /
set_design_rules -same_polarity
set_reset_inputs rst_ni

read_sdc $::env(TDR_SDC)

synthesize -stages $out/stages

write_netlist $out/netlist.v

report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 20 > $out/paths.txt
report_worst_slack -max > $out/worst_slack.txt

# Macros of the RAM wrapper
set macros [open $out/macros.txt w]
foreach cell [get_cells -quiet -filter "is_macro == true" *] {
  puts $macros "[get_full_name $cell] [get_property $cell ref_name]"
}
close $macros

# Cells, area and worst setup slack of the whole and of each kept unit. The
# estimate counts the buffers that layout will add on wide nets. The plain
# timing leaves those nets unbuffered, so it is the pessimistic figure.
proc estimate_slacks {path} {
  set slacks [dict create]
  set module ""
  set channel [open $path r]
  while {[gets $channel line] >= 0} {
    if {[regexp {^Module (\S+):} $line -> module]} {
      continue
    }
    if {[regexp {^Path from .*, slack (-?[0-9.]+)$} $line -> slack]} {
      if {![dict exists $slacks $module] || $slack < [dict get $slacks $module]} {
        dict set slacks $module $slack
      }
    }
  }
  close $channel
  return $slacks
}

proc slack_text {slack} {
  return [expr {$slack >= 1e29 ? "untimed" : [format %.1f $slack]}]
}

proc summary_line {channel name cells estimate worst} {
  set area 0.0
  foreach cell $cells {
    # Black boxes have no area
    set cell_area [get_property $cell area]
    if {$cell_area ne ""} {
      set area [expr {$area + $cell_area}]
    }
  }
  puts $channel [format "%-12s %10d %12.1f %10s %12s" $name [llength $cells] $area \
    [slack_text $estimate] [slack_text $worst]]
}

set estimates [estimate_slacks $out/estimate.txt]
proc estimate_of {estimates module} {
  return [expr {[dict exists $estimates $module] ? [dict get $estimates $module] : 1e30}]
}

# The estimate reports each module on its own, so the whole takes the worst
# of them, submodules included
proc worst_estimate {estimates} {
  set worst 1e30
  dict for {module slack} $estimates {
    set worst [expr {min($worst, $slack)}]
  }
  return $worst
}

set summary [open $out/summary.txt w]
summary_line $summary $top [get_cells *] [worst_estimate $estimates] [worst_slack -max]

set instances [env_or TDR_INSTANCES {}]
foreach instance $instances {
  set ends($instance) {}
  set worst($instance) 1e30
}
foreach pin [all_registers -data_pins] {
  set instance [lindex [split [get_full_name $pin] /] 0]
  if {[info exists ends($instance)]} {
    lappend ends($instance) $pin
    set worst($instance) [expr {min($worst($instance), [get_property $pin slack_max])}]
  }
}
foreach instance $instances {
  if {[llength $ends($instance)] > 0} {
    report_checks -path_count 5 -to $ends($instance) > $out/paths_$instance.txt
  }
  regsub {^u_} $instance tdr_ module
  summary_line $summary $instance [get_cells -quiet $instance/*] \
    [estimate_of $estimates $module] $worst($instance)
}
close $summary

if {[env_or TDR_REFERENCE 0]} {
  write_reference -findings $out/reference.found $out/reference.v
}
