# Port budgets of the units from the synthesized block

# Environment: NETLIST, TOP, BLOCK_SDC, UNIT (instance paths), LIBS (one corner's Liberty files), OUT (one
# file of arrival and required times for each instance)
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

# Propagate required times to every pin, not only the endpoints
sta::find_requireds

# Find the leaf pins on the block side of a unit pin, across the other units' hierarchy
proc outside_pins { pin direction } {
  global unit
  set net [get_nets -of_objects $pin]
  set leaves {}
  if { $net == "" } {
    return $leaves
  }
  set connected [$net connected_pin_iterator]
  while { [$connected has_next] } {
    set leaf [$connected next]
    if { [get_property $leaf is_hierarchical] || [string first "$unit/" [get_full_name $leaf]] == 0 } {
      continue
    }

    # A block input port drives the net like a leaf output
    set leaf_direction [get_property $leaf direction]
    if { [$leaf is_top_level_port] } {
      set leaf_direction [expr { $leaf_direction == "input" ? "output" : "input" }]
    }
    if { $leaf_direction == $direction } {
      lappend leaves $leaf
    }
  }
  $connected finish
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

# Find the instance of a child path such as u_lq/u_ordering.u_mark, where a dot
# is either a level of hierarchy or part of a generate block's instance name
proc block_instances { path } {
  set dot [string first . $path]
  if { $dot < 0 } {
    return [list $path]
  }
  set head [string range $path 0 [expr $dot - 1]]
  set found {}
  foreach tail [block_instances [string range $path [expr $dot + 1] end]] {
    lappend found "$head/$tail" "$head.$tail"
  }
  return $found
}

# Write one time line for each pin of a unit instance
proc write_instance_times { out unit } {
  set unit_pins [get_pins $unit/*]
  if { [llength $unit_pins] == 0 } {
    error "unit_budget: no pins on $unit"
  }
  puts "unit_budget: timing [llength $unit_pins] pins of $unit"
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
    write_times $out $direction $name $max $min
  }
}

# Find the macros below a list of instances
proc leaf_macros { cells } {
  set macros {}
  foreach cell $cells {
    if { [get_property $cell is_hierarchical] } {
      set macros [concat $macros [leaf_macros [get_cells -quiet [get_full_name $cell]/*]]]
    } elseif { [string match fakeram* [get_property $cell ref_name]] } {
      lappend macros $cell
    }
  }
  return $macros
}

# Write one time line for each signal pin of the macros of a module that the
# flow merged into its parent, named by the macro pin. Its ports are wired
# straight to the macros, so a macro pin's own arrival or required time is
# that of the port.
proc write_macro_times { out path } {
  set parent [file dirname $path]
  set pattern [expr { $parent == "." ? "*" : "$parent/*" }]
  set prefix "$path."
  set merged {}
  foreach cell [get_cells -quiet $pattern] {
    if { [string first $prefix [get_full_name $cell]] == 0 } {
      lappend merged $cell
    }
  }
  set macros [leaf_macros $merged]
  if { [llength $macros] == 0 } {
    error "unit_budget: no instance and no macros match $path"
  }
  puts "unit_budget: timing the pins of [llength $macros] macros merged from $path"
  puts $out "input clk none none"
  foreach cell $macros {
    set cell_name [get_full_name $cell]
    foreach pin [get_pins -of_objects $cell] {
      if { [get_property $pin is_clock] } {
        continue
      }
      set name [string range [get_full_name $pin] [expr [string length $cell_name] + 1] end]
      set direction [get_property $pin direction]
      if { $direction == "input" } {
        write_times $out input $name [worst_time $pin arrival max] [worst_time $pin arrival min]
      } else {
        write_times $out output $name [worst_time $pin required max] [worst_time $pin required min]
      }
    }
  }
}

proc write_times { out direction name max min } {
  if { $max == "" } {
    set max none
  } else {
    set max [format %.1f $max]
  }
  if { $min == "" } {
    set min none
  } else {
    set min [format %.1f $min]
  }
  puts $out "$direction $name $max $min"
}

if { [llength $::env(UNIT)] != [llength $::env(OUT)] } {
  error "unit_budget: UNIT and OUT differ in length"
}
foreach path $::env(UNIT) file $::env(OUT) {
  set matches {}
  foreach candidate [block_instances $path] {
    if { [get_cells -quiet $candidate] != "" } {
      lappend matches $candidate
    }
  }
  if { [llength $matches] > 1 } {
    error "unit_budget: [llength $matches] instances match $path: $matches"
  }
  set out [open $file w]
  if { [llength $matches] == 1 } {
    set unit [lindex $matches 0]
    write_instance_times $out $unit
  } else {
    write_macro_times $out $path
  }
  close $out
  puts "unit_budget: wrote $file"
}
