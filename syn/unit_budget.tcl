# Port budgets of the laid-out units, measured in the whole netlist

set budget_in  $::in_max
set budget_out $::out_max
set period [get_property [get_clocks clk] period]

# Laid-out modules and their port budgets
source [file join [file dirname [info script]] units.tcl]
if {![llength $unit_modules]} {
  puts "Error: no unit settings in syn/pnr"
  exit 1
}

source [file join [file dirname [info script]] budgets.tcl]
set budgets [dict create]
foreach entry $port_budgets {
  lassign $entry module direction name first last budget
  if {$first eq "-"} {
    dict set budgets [list $module $direction $name] $budget
    continue
  }
  for {set bit $first} {$bit <= $last} {incr bit} {
    dict set budgets [list $module $direction "$name\[$bit\]"] $budget
  }
}

proc port_budget {module direction name} {
  global budgets budget_in budget_out
  set key [list $module $direction $name]
  if {[dict exists $budgets $key]} { return [dict get $budgets $key] }
  return [expr {$direction eq "input" ? $budget_in : $budget_out}]
}

# get_property parses its options on every call, which took most of the run
# time over some 50,000 port bits, so the loops read properties directly.
proc property {object name} {
  return [sta::get_object_property $object $name]
}

proc time_value {text} {
  if {[regexp {^-?[0-9]+(\.[0-9]*)?(e[-+]?[0-9]+)?$} $text]} { return $text }
  return {}
}

proc latest_arrival {pin} {
  set latest {}
  foreach edge {rise fall} {
    set arrival [time_value [property $pin arrival_max_$edge]]
    if {$arrival ne {} && ($latest eq {} || $arrival > $latest)} { set latest $arrival }
  }
  return $latest
}

proc arc_delay {arc} {
  set delay 0.0
  foreach edge {rise fall} {
    set value [time_value [property $arc delay_max_$edge]]
    if {$value ne {} && $value > $delay} { set delay $value }
  }
  return $delay
}

# Gate latches
#
# A gate latch ends a path at the falling edge when the data comes early, and
# at zero slack when it borrows, which hides the margin at the gating check
# behind it. We want the path through the open latch to the gating check
# instead, so each D pin gets a plain limit: the required time at Q less the
# D-to-Q delay, rounded down to the picosecond, with no borrowing.
sta::find_requireds
set latch_data [dict create]
set limits [dict create]
foreach data_pin [all_registers -level_sensitive -data_pins] {
  dict set latch_data [property $data_pin full_name] 1
  set output_pin [get_pins -of_objects [get_cells -of_objects $data_pin] -filter "direction==output"]
  set required $period
  foreach edge {rise fall} {
    set arrival [time_value [property $output_pin arrival_max_$edge]]
    set slack [time_value [property $output_pin slack_max_$edge]]
    if {$arrival ne {} && $slack ne {} && $arrival + $slack < $required} {
      set required [expr {$arrival + $slack}]
    }
  }
  set through 0.0
  foreach arc [get_timing_edges -from $data_pin -to $output_pin] {
    set through [expr {max($through, [arc_delay $arc])}]
  }
  dict lappend limits [expr {int(floor($required - $through))}] $data_pin
}
set_max_time_borrow 0 [all_registers -level_sensitive -data_pins]
dict for {limit pins} $limits {
  set_max_delay $limit -to $pins
}

# Search arrivals and required times once here. Without it the first arrivals
# read after the new limits came back empty, and every slack read ran a search
# of its own.
sta::find_requireds

# Leaf pins and ports on the net of a pin, across the hierarchy
proc net_pins {pin} {
  set pins {}
  set iterator [$pin connected_pin_iterator]
  while {[$iterator has_next]} {
    set other [$iterator next]
    if {![$other is_hierarchical]} { lappend pins $other }
  }
  $iterator finish
  return $pins
}

# Split of the paths through one unit port. The time before the port is the
# latest arrival at the net driver. The time after it is the longest path from
# the loads on the far side, found from their required times. Without wires
# both ends of a net see the same arrival.
#
# The driver is looked up first, so the clock and reset nets, which reach every
# flop, are never walked pin by pin.
proc port_times {port inside} {
  global period
  set net [$port net]
  if {$net eq "NULL"} {
    return [list open {} {} {} {}]
  }
  set drivers [sta::net_driver_pins $net]
  if {[llength $drivers] != 1} {
    return [list "drivers=[llength $drivers]" {} {} {} {}]
  }
  set driver [lindex $drivers 0]
  if {[llength [property $driver clocks]]} {
    return [list clock {} {} $driver {}]
  }
  set source [expr {[$driver is_top_level_port] ? "port" : "cell"}]
  set before [latest_arrival $driver]
  if {$before eq {}} {
    return [list $source {} {} $driver {}]
  }

  set far_side [expr {[property $port direction] eq "input"}]
  set loads {}
  foreach pin [net_pins $port] {
    if {[$pin is_load]
        && ([string first "$inside/" [property $pin full_name]] == 0) == $far_side} {
      lappend loads $pin
    }
  }

  set required {}
  set worst_load {}
  foreach edge {rise fall} {
    set arrival [time_value [property $driver arrival_max_$edge]]
    if {$arrival eq {}} { continue }
    foreach load $loads {
      set slack [time_value [property $load slack_max_$edge]]
      if {$slack ne {} && ($required eq {} || $arrival + $slack < $required)} {
        set required [expr {$arrival + $slack}]
        set worst_load $load
      }
    }
  }
  set after [expr {$required eq {} ? {} : $period - $required}]
  return [list $source $before $after $driver $worst_load]
}

# Worst path through a port, walked back along the latest arrivals to a clock
# pin or an input port, and forward along the smallest slacks to an endpoint
proc path_start {pin} {
  while {![$pin is_top_level_port]} {
    set best {}
    set best_time {}
    foreach arc [get_timing_edges -to $pin] {
      set from [property $arc from_pin]
      set arrival [latest_arrival $from]
      if {$arrival eq {}} { continue }
      set time [expr {$arrival + [arc_delay $arc]}]
      if {$best_time eq {} || $time > $best_time} {
        set best $from
        set best_time $time
      }
    }
    if {$best eq {} || [llength [property $best clocks]]} { return $pin }
    foreach other [net_pins $best] {
      if {[$other is_driver]} { set pin $other }
    }
  }
  return $pin
}

proc path_end {pin} {
  global latch_data
  while {![dict exists $latch_data [property $pin full_name]]} {
    set best {}
    set best_slack {}
    foreach arc [get_timing_edges -from $pin] {
      foreach load [net_pins [property $arc to_pin]] {
        if {![$load is_load]} { continue }
        set slack [time_value [property $load slack_max]]
        if {$slack ne {} && ($best_slack eq {} || $slack < $best_slack)} {
          set best $load
          set best_slack $slack
        }
      }
    }
    if {$best eq {}} { return $pin }
    set pin $best
  }
  return $pin
}

proc format_time {value} {
  if {$value eq {}} { return "-" }
  return [format %.1f $value]
}

# Paths straight through a unit
#
# A unit layout holds a path from an input to an output to the period less
# both port budgets, so the budgets of such a pair must leave room for the
# logic between them. From every input we walk its loads inside the unit up
# to register and latch data, clock and reset pins, and keep for every output
# on the way the longest delay, taking the slower of the rise and fall delay
# of each arc. Without wires a net adds no delay.
proc reach_outputs {pin inside} {
  global through_memo output_drivers stop_pins
  set name [property $pin full_name]
  if {[dict exists $through_memo $name]} { return [dict get $through_memo $name] }
  dict set through_memo $name {}
  set found [dict create]
  if {[dict exists $stop_pins $name]} { return $found }
  if {[$pin is_driver]} {
    if {[dict exists $output_drivers $name]} {
      foreach output [dict get $output_drivers $name] { dict set found $output 0.0 }
    }
    foreach load [net_pins $pin] {
      if {[$load is_load] && [string first "$inside/" [property $load full_name]] == 0} {
        dict for {output delay} [reach_outputs $load $inside] {
          if {![dict exists $found $output] || $delay > [dict get $found $output]} {
            dict set found $output $delay
          }
        }
      }
    }
  } else {
    foreach arc [get_timing_edges -from $pin] {
      set delay [arc_delay $arc]
      dict for {output after} [reach_outputs [property $arc to_pin] $inside] {
        set total [expr {$delay + $after}]
        if {![dict exists $found $output] || $total > [dict get $found $output]} {
          dict set found $output $total
        }
      }
    }
  }
  dict set through_memo $name $found
  return $found
}

# The search does not take the arcs from a set or clear pin to the output, so
# neither does the walk.
set stop_pins $latch_data
foreach pin [concat [all_registers -clock_pins] [all_registers -async_pins]] {
  dict set stop_pins [property $pin full_name] 1
}

# Unit instances
proc find_units {parent} {
  global unit_modules
  set found {}
  set iterator [$parent child_iterator]
  while {[$iterator has_next]} {
    set child [$iterator next]
    if {[$child is_leaf]} { continue }
    set module [lindex [split [property $child ref_name] "\$"] 0]
    if {$module in $unit_modules} {
      lappend found [list $child $module]
    }
    lappend found {*}[find_units $child]
  }
  $iterator finish
  return $found
}

# Unit outputs on the net of a unit input, when no glue sits between them
proc driving_ports {port} {
  global unit_instances
  set found {}
  set iterator [$port connected_pin_iterator]
  while {[$iterator has_next]} {
    set other [$iterator next]
    if {[$other is_hierarchical] && [property $other direction] eq "output"
        && [dict exists $unit_instances [property [$other instance] full_name]]} {
      lappend found [property $other full_name]
    }
  }
  $iterator finish
  return $found
}

set units [find_units [sta::top_instance]]
set unit_instances [dict create]
foreach entry $units {
  dict set unit_instances [property [lindex $entry 0] full_name] [lindex $entry 1]
}

write_report units.rpt {
  puts "budget $budget_in $budget_out period $period"
  foreach module $unit_modules {
    puts "module $module"
  }

  set worst [dict create]
  foreach entry $units {
    lassign $entry instance module
    set inside [property $instance full_name]
    puts "instance $inside $module"

    set output_drivers [dict create]
    set input_ports {}
    set iterator [$instance pin_iterator]
    while {[$iterator has_next]} {
      set port [$iterator next]
      set direction [property $port direction]
      set name [property $port name]
      set budget [port_budget $module $direction $name]
      lassign [port_times $port $inside] source before after driver load
      if {$driver ne {} && $source ne "clock"} {
        if {$direction eq "output"} {
          dict lappend output_drivers [property $driver full_name] $name
        } elseif {$before ne {}} {
          lappend input_ports $driver $name
        }
      }
      set before [format_time $before]
      set after [format_time $after]
      puts "port $inside $name $direction $source $before $after $budget"

      if {$direction eq "input" && $source eq "cell"} {
        foreach other [driving_ports $port] {
          if {[string first "[file dirname $other]/" $inside/] != 0} {
            puts "link $other $inside/$name"
          }
        }
      }

      # Worst bit of each bus over either side
      if {$source eq "clock"} { continue }
      if {$direction eq "input"} {
        set far [expr {$source ne "cell" ? "-" : $before}]
        set near $after
      } else {
        set far $after
        set near $before
      }
      set used 0
      if {$far ne "-"} { set used [expr {max($used, $far - $budget)}] }
      if {$near ne "-"} { set used [expr {max($used, $near - ($period - $budget))}] }
      if {$used > 0} {
        set key [list $inside [regsub {\[\d+\]$} $name {}]]
        if {![dict exists $worst $key] || $used > [lindex [dict get $worst $key] 0]} {
          dict set worst $key [list $used $port $driver $load]
        }
      }
    }
    $iterator finish

    # The walk starts at each input's driver outside the unit, so a net from an
    # input straight to an output is found as well
    set through_memo [dict create]
    foreach {driver name} $input_ports {
      dict for {output delay} [reach_outputs $driver $inside] {
        puts "through $inside $name $output [format %.1f $delay]"
      }
    }
  }

  dict for {key value} $worst {
    lassign $value used port driver load
    set start [expr {$driver eq {} ? "-" : [property [path_start $driver] full_name]}]
    set end [expr {$load eq {} ? "-" : [property [path_end $load] full_name]}]
    puts "path [property $port full_name] $start $end"
  }
}
