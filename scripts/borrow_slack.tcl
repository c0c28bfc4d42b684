# Setup slack behind the borrowing clock-gate latches of a finished unit layout,
# read from its final database and extracted parasitics with propagated clocks.
# Run through the flow's run target (see "Results" in the layout document):
#   make -C $FLOW_HOME run DESIGN_CONFIG=syn/pnr/UNIT.mk WORK_HOME=build/pnr/UNIT \
#     RUN_SCRIPT=$PWD/scripts/borrow_slack.tcl
# A borrowing latch reports zero slack at its D pin and hands the borrowed time
# to the paths behind it, so flops, gating checks and outputs are read apart.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

proc worst_of {scene args} {
  set ends [find_timing_paths -path_delay max -scenes $scene -group_path_count 1 \
    -endpoint_path_count 1 {*}$args]
  if {[llength $ends] == 0} {
    return none
  }

  # One path per group comes back, so take the least of them
  set worst {}
  foreach path_end $ends {
    set slack [sta::time_sta_ui [$path_end slack]]
    if {$worst eq {} || $slack < $worst} {
      set worst $slack
    }
  }
  return [format %.1f $worst]
}

set stream [open $::env(REPORTS_DIR)/6_borrow_slack.rpt w]
foreach scene [sta::scenes] {
  set flops [worst_of $scene -to [all_registers -edge_triggered -data_pins]]
  set gating [worst_of $scene -path_group [list {gated clock}]]
  set outputs [worst_of $scene -to [all_outputs]]
  puts $stream "borrow $scene flops $flops gating $gating outputs $outputs"
}
close $stream
