# Sigtuna-AE timing constraints, ASAP7 (ps)

# 400 MHz core clock
set clk_period 2500
set clk_port   [get_ports -quiet clk]
create_clock -name clk -period $clk_period $clk_port

# Port budgets
#
# The block sits next to concentrator logic on the same clock, and we give
# that logic a fifth of the period on each side. The minimum delays stand for
# the contamination delay of the neighbouring flops.
set in_max  500
set in_min  50
set out_max 500
set out_min 0

set inputs [all_inputs -no_clocks]

if {[llength $inputs]} {
  set_input_delay -clock clk -max $in_max $inputs
  set_input_delay -clock clk -min $in_min $inputs
}

set outputs [all_outputs]
if {[llength $outputs]} {
  set_output_delay -clock clk -max $out_max $outputs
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

# Resets before placement
#
# Until the layout flow has buffered them, each synchronized reset drives
# thousands of pins from one flop, and its transition of several nanoseconds
# spills into every gate that also uses the reset as data. Before placement we
# therefore time the design with the reset released, by holding the reset
# ports and the synchronizer outputs at their inactive value. The layout flow
# sets SAE_TIME_RESETS=1 once the nets are buffered, and then times reset
# recovery and removal and the reset fanout as well.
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
