# Sigtuna-AE timing constraints, ASAP7 (ps)

# 400 MHz core clock
#
# A part laid out below its unit's clock gates takes the gated clocks as
# input ports whose names end in gclk. Those carry the core clock as well.
set clk_period 2500
set clk_ports  [get_ports -quiet -filter "direction==input" {clk *gclk}]
create_clock -name clk -period $clk_period $clk_ports

# Port budgets
#
# The block sits next to concentrator logic on the same clock, and we give
# that logic a fifth of the period on each side. At the block's ports we count
# on 50 ps of contamination delay in the concentrator's flops. Inside the block
# a unit's outputs promise none (out_min 0), so a laid-out unit takes its
# inputs at in_min 0 and its own hold repair covers them.
set in_max  500
set in_min  50
set out_max 500
set out_min 0
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) ne "sae_top"} {
  set in_min 0
}

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# Budgets of a laid-out unit
#
# A unit laid out alone takes the maximum delays of its listed ports from
# syn/budgets.tcl, which make synth derives from the whole netlist. The flow
# reads a copy of this file from its results folder, so the table is found
# next to SDC_FILE. The block itself (sae_top) has no entries.
set input_groups [dict create]
set output_groups [dict create]
if {[info exists ::env(DESIGN_NAME)] && [info exists ::env(SDC_FILE)]} {
  source [file join [file dirname $::env(SDC_FILE)] budgets.tcl]
  foreach entry $port_budgets {
    lassign $entry module direction name first last budget
    if {$module ne $::env(DESIGN_NAME)} {
      continue
    }
    if {$first eq "-"} {
      set names [list $name]
    } else {
      set names {}
      for {set bit $first} {$bit <= $last} {incr bit} {
        lappend names "$name\[$bit\]"
      }
    }
    set ports {}
    foreach port_name $names {
      lappend ports {*}[get_ports -quiet $port_name]
    }
    if {[llength $ports]} {
      dict lappend ${direction}_groups $budget {*}$ports
      puts "constraints: $direction $name $first $last budget $budget ps on [llength $ports] ports"
    } else {
      puts "constraints: no port $name of $module for its budget"
    }
  }
}

proc group_ports {groups all default} {
  set listed [dict create]
  dict for {budget ports} $groups {
    foreach port $ports { dict set listed [get_full_name $port] 1 }
  }
  set rest {}
  foreach port $all {
    if {![dict exists $listed [get_full_name $port]]} { lappend rest $port }
  }
  if {[llength $rest]} {
    dict lappend groups $default {*}$rest
  }
  return $groups
}
set input_groups [group_ports $input_groups $inputs $in_max]
set output_groups [group_ports $output_groups $outputs $out_max]

dict for {budget ports} $input_groups {
  set_input_delay -clock clk -max $budget $ports
}
if {[llength $inputs]} {
  set_input_delay -clock clk -min $in_min $inputs
}

dict for {budget ports} $output_groups {
  set_output_delay -clock clk -max $budget $ports
}
if {[llength $outputs]} {
  set_output_delay -clock clk -min $out_min $outputs
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs

# Clock gates
#
# Every sae_clock_gate ends in an AND of the clock and the voted latch
# outputs. The enable must settle before the rising clock edge and hold
# until the falling edge.
set_clock_gating_check -setup 0 -hold 0 [get_clocks clk]

# The voted enable also reaches the gated flops through the AND, but only as
# their clock. That leg is a clock path, already covered by the gating check
# at the AND input, so it is cut here instead of being left unconstrained.
set_false_path -from [all_registers -level_sensitive] -to [all_registers -clock_pins]

# Resets of an unbuffered netlist
#
# In the synthesized netlist each synchronized reset drives thousands of pins
# from one flop, and its transition of several nanoseconds spills into every
# gate that also uses the reset as data. We therefore time such a netlist with
# the reset released, by holding the reset ports and the synchronizer outputs
# at their inactive value. The unit layouts set SAE_TIME_RESETS=1 and time
# recovery and removal behind their reset ports, and make synth sets it for
# its copy of the netlist with buffered reset trees (syn/reset_tree.tcl).
if {![info exists ::env(SAE_TIME_RESETS)] || $::env(SAE_TIME_RESETS) != 1} {
  set reset_ports [get_ports -quiet {rst_n rst_tmr_n*}]
  if {[llength $reset_ports]} {
    set_case_analysis 1 $reset_ports
  }
  foreach cell [get_cells -hierarchical -quiet {*u_reset_sync.*}] {
    foreach pin [get_pins -quiet -of_objects $cell -filter "direction==output"] {
      set_case_analysis [expr {[string match *QN [get_full_name $pin]] ? 0 : 1}] $pin
    }
  }
}

# Layout only: port delays from the clock tree
#
# In layout the clock is propagated, and a flop that captures straight from
# an input port sees the whole insertion delay of its tree (about 200 ps at WC
# and 110 ps at BC in sae_quant). In the block the neighbour that drives the
# port sits on the same tree, so we measure every port delay from the clock
# pin of one of the unit's own flops on the ungated clock instead of from the
# ideal edge. The budgets above keep their values, and the reference follows
# each corner's insertion delay. Before clock tree synthesis the clock is
# ideal and the reference adds nothing. A flop clocked straight from a gclk
# port counts as ungated, since its gate sits outside the unit.
if {[info exists ::env(SAE_TIME_RESETS)] && $::env(SAE_TIME_RESETS) == 1
    && [llength $clk_ports]} {
  set clock_nets [dict create]
  foreach port $clk_ports {
    dict set clock_nets [get_full_name $port] 1
  }
  set clock_pins [all_registers -clock_pins -edge_triggered]
  set ungated {}
  foreach pin $clock_pins {
    if {[dict exists $clock_nets [get_full_name [get_nets -of_objects $pin]]]} {
      lappend ungated $pin
    }
  }

  # A unit whose flops all sit behind clock gates is measured from a gated
  # flop, which moves the gate delay from the setup to the hold margin.
  if {![llength $ungated]} {
    set ungated $clock_pins
  }

  set reference_pin {}
  foreach pin $ungated {
    if {![llength $reference_pin]
        || [string compare [get_full_name $pin] [get_full_name $reference_pin]] < 0} {
      set reference_pin $pin
    }
  }

  if {[llength $reference_pin]} {
    puts "constraints: port delays from [get_full_name $reference_pin]"
    dict for {budget ports} $input_groups {
      set_input_delay -clock clk -max $budget -reference_pin $reference_pin $ports
    }
    if {[llength $inputs]} {
      set_input_delay -clock clk -min $in_min -reference_pin $reference_pin $inputs
    }
    dict for {budget ports} $output_groups {
      set_output_delay -clock clk -max $budget -reference_pin $reference_pin $ports
    }
    if {[llength $outputs]} {
      set_output_delay -clock clk -min $out_min -reference_pin $reference_pin $outputs
    }
  }
}
