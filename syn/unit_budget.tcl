# Port budgets of one unit from the synthesized block

# Environment: NETLIST, TOP, BLOCK_SDC, UNIT (instance path), LIBS, OUT (text of arrival and required times)
foreach name {NETLIST TOP BLOCK_SDC UNIT LIBS OUT} {
  if { ![info exists ::env($name)] } {
    error "unit_budget: $name is not set"
  }
}

# Load and time the block
foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(BLOCK_SDC)

report_worst_slack -max
report_worst_slack -min

set unit $::env(UNIT)
set unit_pins [get_pins $unit/*]
if { [llength $unit_pins] == 0 } {
  error "unit_budget: no pins on $unit"
}
puts "unit_budget: timing [llength $unit_pins] pins of $unit"

# Find the leaf pins on the block side of a unit pin
proc outside_pins { pin direction } {
  global unit
  set net [get_nets -of_objects $pin]
  set leaves {}
  if { $net == "" } {
    return $leaves
  }
  foreach leaf [get_pins -of_objects $net] {
    if { [get_property $leaf is_hierarchical] || [string first "$unit/" [get_full_name $leaf]] == 0 } {
      continue
    }
    if { [get_property $leaf direction] == $direction } {
      lappend leaves $leaf
    }
  }
  foreach port [get_ports -quiet -of_objects $net] {
    if { [get_property $port direction] != $direction } {
      lappend leaves [sta::get_port_pin $port]
    }
  }
  return $leaves
}

# Take the worst arrival or required time over a pin's vertices
proc worst_time { pin what min_max } {
  set worst ""
  foreach vertex [$pin vertices] {
    if { $vertex == "NULL" } {
      continue
    }
    if { $what == "arrival" } {
      set path [sta::vertex_worst_arrival_path $vertex $min_max]
    } else {
      set path [sta::vertex_worst_slack_path $vertex $min_max]
    }
    if { $path == "NULL" } {
      continue
    }
    # Path times are in seconds
    set time [$path $what]
    if { abs($time) > 1e20 } {
      continue
    }
    set time [expr { $time * 1e12 }]
    set later_is_worse [expr { ($what == "arrival") == ($min_max == "max") }]
    if { $worst == "" || ($later_is_worse && $time > $worst) || (!$later_is_worse && $time < $worst) } {
      set worst $time
    }
  }
  return $worst
}

set out [open $::env(OUT) w]
foreach pin $unit_pins {
  set name [string range [get_full_name $pin] [expr [string length $unit] + 1] end]
  set direction [get_property $pin direction]
  if { $direction == "input" } {
    # Arrival at the block-side driver
    set max ""
    set min ""
    foreach driver [outside_pins $pin output] {
      set time [worst_time $driver arrival max]
      if { $time != "" && ($max == "" || $time > $max) } {
        set max $time
      }
      set time [worst_time $driver arrival min]
      if { $time != "" && ($min == "" || $time < $min) } {
        set min $time
      }
    }
  } else {
    # Required time at the block-side loads
    set max ""
    set min ""
    foreach load [outside_pins $pin input] {
      set time [worst_time $load required max]
      if { $time != "" && ($max == "" || $time < $max) } {
        set max $time
      }
      set time [worst_time $load required min]
      if { $time != "" && ($min == "" || $time > $min) } {
        set min $time
      }
    }
  }
  if { $max == "" } {
    set max none
  }
  if { $min == "" } {
    set min none
  }
  if { $max != "none" } {
    set max [format %.1f $max]
  }
  if { $min != "none" } {
    set min [format %.1f $min]
  }
  puts $out "$direction $name $max $min"
}
close $out
puts "unit_budget: wrote $::env(OUT)"
