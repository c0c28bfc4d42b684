# Reset release timing of the netlist with buffered reset trees, at one corner

foreach name {SAE_NETLIST SAE_TOP SAE_SDC SAE_REPORTS SAE_CORNER SAE_LIBS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "Error: $name is not set"
    exit 1
  }
}
set reports $::env(SAE_REPORTS)
set corner $::env(SAE_CORNER)

foreach lib $::env(SAE_LIBS) { read_liberty $lib }
read_verilog $::env(SAE_NETLIST)
link_design $::env(SAE_TOP)

# The SDC times the reset paths only with this set
set ::env(SAE_TIME_RESETS) 1
read_sdc $::env(SAE_SDC)

proc property {object name} {
  return [sta::get_object_property $object $name]
}

proc time_value {text} {
  if {[regexp {^-?[0-9]+(\.[0-9]*)?(e[-+]?[0-9]+)?$} $text]} { return $text }
  return {}
}

# Start points of the reset release: the reset port and the synchronizer flops
set sync_cells {}
foreach cell [all_registers -cells] {
  if {[string match {*u_reset_sync*} [get_full_name $cell]]} { lappend sync_cells $cell }
}
set reset_starts [concat [get_ports -quiet rst_n] $sync_cells]
if {![llength $sync_cells] || ![llength [get_ports -quiet rst_n]]} {
  puts "Error: no reset port or synchronizer flops"
  exit 1
}

# Every path from them, one per endpoint, sorted by kind of check. Besides
# recovery and removal, the reset reaches data pins, outputs and clock-gate
# enables as logic.
proc worst_by_kind {delay} {
  global reset_starts
  set found [dict create]
  foreach path_end [find_timing_paths -from $reset_starts -path_delay $delay \
                      -group_path_count 100000000 -endpoint_path_count 1] {
    set end [get_full_name [$path_end pin]]
    if {[$path_end check_role] in {recovery removal}} {
      set kind async
    } elseif {[$path_end is_gated_clock]} {
      set kind gating
    } else {
      set kind data
    }
    set start [get_full_name [[[$path_end path] start_path] pin]]
    set key [list $kind [expr {$start eq "rst_n" ? "rst_n" : "synchronizers"}]]
    set slack [sta::time_sta_ui [$path_end slack]]
    if {![dict exists $found $key]} {
      dict set found $key [list $slack $end $start 0 0]
    }
    set row [dict get $found $key]
    lset row 3 [expr {[lindex $row 3] + 1}]
    if {$slack < 0} { lset row 4 [expr {[lindex $row 4] + 1}] }
    if {$slack < [lindex $row 0]} {
      lset row 0 $slack
      lset row 1 $end
      lset row 2 $start
    }
    dict set found $key $row
  }
  return $found
}

set handle [open [file join $reports reset_[string tolower $corner].rpt] w]
puts $handle "=== reset_[string tolower $corner].rpt"
puts $handle "corner $corner"
puts $handle "async pins [llength [all_registers -async_pins]]"

foreach {delay names} {max {async recovery data setup gating setup_gating}
                       min {async removal data hold gating hold_gating}} {
  set found [worst_by_kind $delay]
  foreach {kind check} $names {
    foreach source {synchronizers rst_n} {
      if {[dict exists $found [list $kind $source]]} {
        lassign [dict get $found [list $kind $source]] slack end start count failing
        puts $handle "check $check $source [format %.1f $slack] $end $start $count $failing"
      } else {
        puts $handle "check $check $source - - - 0 0"
      }
    }
  }
}

# Arrival at the unit ports, from the trees of reset_tree.tcl
set tree [open [file join $reports reset_tree.txt]]
while {[gets $tree line] >= 0} {
  if {![regexp {^port (\S+) (\S+) (\S+) (\S+)$} $line -> instance module net pin_name]} {
    continue
  }
  set pin [get_pins -quiet $pin_name]
  set latest {}
  set earliest {}
  if {[llength $pin]} {
    foreach edge {rise fall} {
      set late [time_value [property $pin arrival_max_$edge]]
      set early [time_value [property $pin arrival_min_$edge]]
      if {$late ne {} && ($latest eq {} || $late > $latest)} { set latest $late }
      if {$early ne {} && ($earliest eq {} || $early < $earliest)} { set earliest $early }
    }
  }
  foreach value {latest earliest} {
    set $value [expr {[set $value] eq {} ? "-" : [format %.1f [set $value]]}]
  }
  puts $handle "port $instance $module $net $latest $earliest"
}
close $tree

puts $handle "=== end"
close $handle

# Worst paths in full, for reading
report_checks -path_delay max -path_group asynchronous -format full -digits 1
report_checks -path_delay min -path_group asynchronous -format full -digits 1
