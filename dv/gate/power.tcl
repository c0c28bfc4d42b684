# Power of the sae_top netlist from the activity of one measured window

foreach name {SAE_LIBS SAE_NETLIST SAE_VCD SAE_SCOPE SAE_CLOCK_PS} {
  if {![info exists ::env($name)]} {
    puts "power.tcl: $name is not set"
    exit 1
  }
}

foreach lib $::env(SAE_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SAE_NETLIST)
link_design sae_top

# Ideal clock, no clock tree before placement
create_clock -name clk -period $::env(SAE_CLOCK_PS) [get_ports clk]

read_vcd -scope $::env(SAE_SCOPE) $::env(SAE_VCD)
report_activity_annotation

puts "== total"
report_power -digits 6

# Cells that drive a clock (clock-gate ANDs, ICG cells, buffers)
set scene [sta::cmd_scene]
set leaves [sta::network_leaf_instances]
foreach pin [get_pins -hierarchical -filter "direction == output" *] {
  if {![get_property $pin is_hierarchical] && [get_property $pin clocks] ne ""} {
    set name [get_full_name $pin]
    set clock_output([string range $name 0 [expr {[string last / $name] - 1}]]) 1
  }
}

# Power of every leaf cell
foreach inst $leaves {
  set name [get_full_name $inst]
  set cell_of($name) $inst
  set full($name) [sta::instance_power $inst $scene]
}

# The clock-pin part of a flop or latch is what its internal power loses when its clock pin stops.
# OpenSTA keeps the defined clock's activity on pins driven straight from the clock port, so the
# clock is removed first. A cell that drives a clock has an input on the clock port, and its power
# must not move when the clock goes. Where every such cell is clocked itself (ICG cells), the
# registers are compared instead, which costs one more power update. No global activity may be set
# in this script, because OpenSTA 3.1.0 then crashes on the first power query after delete_clock.
foreach pin [get_pins -hierarchical -filter "is_register_clock" *] {
  set name [get_full_name $pin]
  set cell [string range $name 0 [expr {[string last / $name] - 1}]]
  set registered($cell) $cell_of($cell)
}
set checked {}
foreach name [array names clock_output] {
  if {![info exists registered($name)]} {
    lappend checked $name
  }
}
set check_kind drivers
delete_clock [get_clocks clk]
if {$checked eq {}} {
  set check_kind registers
  set checked [array names registered]
  foreach name $checked {
    set unclocked($name) [sta::instance_power $cell_of($name) $scene]
  }
}

foreach pin [get_pins -hierarchical -filter "is_register_clock" *] {
  sta::set_power_pin_activity $pin 0.0 0.5
}
foreach {name inst} [array get registered] {
  set stopped($name) [sta::instance_power $inst $scene]
}
if {$check_kind eq "drivers"} {
  foreach name $checked {
    set unclocked($name) [sta::instance_power $cell_of($name) $scene]
  }
}
set before 0.0
set after 0.0
foreach name $checked {
  set before [expr {$before + [lindex $full($name) 3]}]
  set after [expr {$after + [lindex $unclocked($name) 3]}]
}
puts "== clock removed"
puts [format "clock check %s %d %.6e %.6e" $check_kind [llength $checked] $before $after]

# One line per group of cells: hierarchy row, cell type, clock-network flag, count, then internal,
# switching, leakage and clock-pin internal power in watts
foreach inst $leaves {
  set name [get_full_name $inst]
  set path [split $name /]
  if {[llength $path] == 1} {
    set row "(top)"
  } elseif {[llength $path] == 2} {
    set row "[lindex $path 0]/(own)"
  } else {
    set row "[lindex $path 0]/[lindex $path 1]"
  }
  set network [info exists clock_output($name)]
  set key [list $row [get_property $inst ref_name] $network]
  lassign $full($name) internal switching leakage
  set clock_pins 0.0
  if {[info exists stopped($name)]} {
    set clock_pins [expr {$internal - [lindex $stopped($name) 0]}]
  }
  if {![info exists sums($key)]} {
    set sums($key) {0 0.0 0.0 0.0 0.0}
  }
  lassign $sums($key) count sum_internal sum_switching sum_leakage sum_clock
  set sums($key) [list [expr {$count + 1}] [expr {$sum_internal + $internal}] \
                    [expr {$sum_switching + $switching}] [expr {$sum_leakage + $leakage}] \
                    [expr {$sum_clock + $clock_pins}]]
}
puts "== cells"
foreach key [lsort [array names sums]] {
  lassign $key row cell network
  lassign $sums($key) count internal switching leakage clock_pins
  puts [format "%s %s %d %d %.6e %.6e %.6e %.6e" $row $cell $network $count $internal $switching $leakage \
          $clock_pins]
}
puts "== end"
