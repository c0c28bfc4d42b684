# Reset trees of the synthesized netlist, built without placement (OpenROAD)
#
# Synthesis leaves every synchronized reset as one net into thousands of pins.
# We buffer these nets the way the unit layouts meet them: a laid-out unit
# instance takes each reset at its port through one input buffer and fans it
# out behind that, so the arrival at that buffer's input is the arrival at the
# unit port. Loads outside every laid-out unit, and the unit port buffers,
# are fanned out from the root. The trees are balanced, with loads grouped by
# name so that a buffer serves one part of the hierarchy, and no wire is
# modelled, as in the rest of make synth.

foreach name {SAE_NETLIST SAE_TOP SAE_LIBS SAE_LEFS SAE_UNITS SAE_REPORTS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "Error: $name is not set"
    exit 1
  }
}
set reports $::env(SAE_REPORTS)
set buffer_cell BUFx4f_ASAP7_75t_R
set fanout 16

foreach lef $::env(SAE_LEFS) { read_lef $lef }
foreach lib $::env(SAE_LIBS) { read_liberty $lib }
read_verilog $::env(SAE_NETLIST)
link_design $::env(SAE_TOP)

# Laid-out unit instances, from units.rpt of the WC timing run
set unit_modules [dict create]
set handle [open $::env(SAE_UNITS)]
while {[gets $handle line] >= 0} {
  if {[regexp {^instance (\S+) (\S+)$} $line -> instance module]} {
    dict set unit_modules $instance $module
  }
}
close $handle
if {![dict size $unit_modules]} {
  puts "Error: no unit instances in $::env(SAE_UNITS)"
  exit 1
}

proc name_of {object} {
  return [get_full_name $object]
}

# Innermost laid-out instance around a cell, or {} at the top
proc unit_of_cell {cell_name} {
  global unit_modules
  set parts [split $cell_name /]
  for {set depth [expr {[llength $parts] - 1}]} {$depth > 0} {incr depth -1} {
    set prefix [join [lrange $parts 0 [expr {$depth - 1}]] /]
    if {[dict exists $unit_modules $prefix]} {
      return $prefix
    }
  }
  return {}
}

proc input_loads {net} {
  return [get_pins -quiet -of_objects $net -filter "direction==input"]
}

proc net_of_output {cell} {
  set pins [get_pins -quiet -of_objects $cell -filter "direction==output"]
  if {[llength $pins] != 1} { return {} }
  return [get_nets -quiet -of_objects $pins]
}

set buffer_count 0
proc add_buffer {loads} {
  global buffer_cell buffer_count
  incr buffer_count
  return [insert_buffer -load_pins $loads -buffer_cell $buffer_cell \
            -buffer_name reset_tree_buf -net_name reset_tree_net]
}

# Balanced tree on one net, built from the loads up. Returns the levels added.
proc balance {net keep} {
  global fanout
  set levels 0
  while {1} {
    set named {}
    foreach pin [input_loads $net] {
      set name [name_of $pin]
      if {![dict exists $keep $name]} { lappend named [list $name $pin] }
    }
    if {[llength $named] < 2 || [llength $named] + [dict size $keep] <= $fanout} { break }
    set loads {}
    foreach entry [lsort -index 0 $named] { lappend loads [lindex $entry 1] }
    for {set first 0} {$first < [llength $loads]} {incr first $fanout} {
      add_buffer [lrange $loads $first [expr {$first + $fanout - 1}]]
    }
    incr levels
  }
  return $levels
}

# Reset nets: the reset port and every net of sae_top itself that reaches an
# asynchronous set or clear pin, less the tie-offs. In the flat netlist a net
# takes its name from the highest level it runs through, so a net inside a
# unit is named with a slash only when the unit made it.
proc is_constant {net} {
  foreach pin [get_pins -quiet -of_objects $net -filter "direction==output"] {
    set inputs [get_pins -quiet -of_objects [get_cells -of_objects $pin] -filter "direction==input"]
    if {![llength $inputs]} { return 1 }
  }
  return 0
}

set root_names [dict create rst_n 1]
set inner [dict create]
foreach pin [all_registers -async_pins] {
  set net [get_nets -quiet -of_objects $pin]
  if {![llength $net]} { continue }
  set name [name_of $net]
  if {[dict exists $root_names $name] || [dict exists $inner $name]} { continue }
  if {[is_constant $net]} {
    dict set inner $name 0
  } elseif {[string first / $name] < 0} {
    dict set root_names $name 1
  } else {
    dict set inner $name [llength [input_loads $net]]
  }
}
set roots {}
foreach name [lsort [dict keys $root_names]] {
  set net [get_nets -quiet $name]
  if {![llength $net]} {
    puts "Error: no reset net $name in the netlist"
    exit 1
  }
  lappend roots [list $name $net]
}
if {[llength $roots] < 2} {
  puts "Error: no synchronized reset net found"
  exit 1
}

# Top-level logic on a reset net (such as a voter) stays on the root, so what
# it drives does not wait for the tree.

set top_registers [dict create]
foreach cell [all_registers -cells] {
  set name [name_of $cell]
  if {[string first / $name] < 0} { dict set top_registers $name 1 }
}

set tree_lines {}
set port_lines {}
foreach entry $roots {
  lassign $entry name net
  set keep [dict create]
  set groups [dict create]
  set load_count 0
  foreach pin [input_loads $net] {
    incr load_count
    set cell [name_of [get_cells -of_objects $pin]]
    if {[string first / $cell] < 0 && ![dict exists $top_registers $cell]} {
      dict set keep [name_of $pin] 1
      continue
    }
    dict lappend groups [unit_of_cell $cell] $pin
  }

  # Unit instances from the innermost out, each behind its port buffer
  set instances [dict create]
  foreach instance [dict keys $groups] {
    for {set inside $instance} {$inside ne {}} {set inside [unit_of_cell $inside]} {
      dict set instances $inside [llength [split $inside /]]
    }
  }
  set ports 0
  foreach instance [lsort -command {apply {{a b} {
    expr {[llength [split $b /]] - [llength [split $a /]]}
  }}} [dict keys $instances]] {
    set buffer [add_buffer [dict get $groups $instance]]
    set port_pin [get_pins -of_objects $buffer -filter "direction==input"]
    balance [net_of_output $buffer] [dict create]
    lappend port_lines [list $instance [dict get $unit_modules $instance] $name \
                          [name_of $port_pin]]
    dict lappend groups [unit_of_cell $instance] $port_pin
    incr ports
  }

  set levels [balance $net $keep]
  lappend tree_lines [list $name $load_count $ports $levels]
}

# Largest fanout left on any net of the trees
set largest 0
foreach entry $roots {
  set count [llength [input_loads [lindex $entry 1]]]
  if {$count > $largest} { set largest $count }
}
foreach net [get_nets -quiet *reset_tree_net*] {
  set count [llength [input_loads $net]]
  if {$count > $largest} { set largest $count }
}

write_verilog [file join $reports reset_tree.v]

set handle [open [file join $reports reset_tree.txt] w]
puts $handle "buffer $buffer_cell fanout $fanout buffers $buffer_count largest $largest"
set unbuffered 0
dict for {name count} $inner {
  if {$count > $fanout} { incr unbuffered }
}
puts $handle "inner [dict size $inner] unbuffered $unbuffered"
dict for {name count} $inner {
  if {$count > $fanout} { puts $handle "unbuffered $name $count" }
}
foreach line $tree_lines {
  puts $handle "tree [join $line { }]"
}
foreach line $port_lines {
  puts $handle "port [join $line { }]"
}
close $handle
puts "reset_tree: $buffer_count buffers, largest fanout $largest"
