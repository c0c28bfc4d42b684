# STA of the synthesized netlist at one corner: WC for setup, BC for hold
#
# Each corner runs in its own session. Read together, the ASAP7 FF and SS
# libraries disagree on the XOR and XNOR arcs, and OpenSTA would then time
# those cells at the fast corner with slow-corner arcs.

foreach name {SAE_NETLIST SAE_TOP SAE_SDC SAE_REPORTS SAE_CORNER SAE_LIBS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "Error: $name is not set"
    exit 1
  }
}
set reports $::env(SAE_REPORTS)
file mkdir $reports

set corner $::env(SAE_CORNER)
foreach lib $::env(SAE_LIBS) { read_liberty $lib }

read_verilog $::env(SAE_NETLIST)
link_design $::env(SAE_TOP)
read_sdc $::env(SAE_SDC)

proc write_report {name body} {
  sta::redirect_file_begin [file join $::reports $name]
  puts "=== $name"
  uplevel 1 $body
  puts "=== end"
  sta::redirect_file_end
}

if {$corner eq "WC"} {
  # Constraint checks
  #
  # OpenSTA puts every register clock pin in the unconstrained group, since only
  # the ideal clock reaches it, and also every pin where logic ends without
  # reaching a register or port (unused outputs of kept modules). Both are
  # counted. An unconstrained register data pin or output port is listed.
  write_report checks.rpt {
    check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock \
      -loops -generated_clocks
    puts "--- unconstrained"
    set clock_pins [dict create]
    foreach pin [all_registers -clock_pins] {
      dict set clock_pins [get_full_name $pin] 1
    }
    set data_ends [dict create]
    foreach pin [concat [all_registers -data_pins] [all_outputs]] {
      dict set data_ends [get_full_name $pin] 1
    }
    set clock_ends 0
    set dead_ends [dict create]
    foreach delay {max min} {
      foreach path_end [find_timing_paths -unconstrained -path_delay $delay \
                          -path_group unconstrained -group_path_count 100000000 \
                          -endpoint_path_count 1] {
        set pin [get_full_name [$path_end pin]]
        if {[dict exists $clock_pins $pin]} {
          incr clock_ends
        } elseif {[dict exists $data_ends $pin]} {
          puts "unconstrained $delay [get_full_name [[$path_end path] pin]] $pin"
        } else {
          dict set dead_ends $pin 1
        }
      }
    }
    puts "register clock pins: [dict size $clock_pins]"
    puts "clock-only endpoints: $clock_ends"
    puts "dead-end pins: [dict size $dead_ends]"
  }

  # Setup at the slow corner
  #
  # A latch that borrows reports zero slack at its D pin and passes the borrowed
  # time on to the gating check, so flops, latches, outputs and gating checks
  # are listed apart.
  write_report setup_wc.rpt {
    report_checks -path_delay max -format slack_only -digits 1
    puts "--- flops"
    report_checks -path_delay max -to [all_registers -edge_triggered -data_pins] \
      -group_path_count 2000 -endpoint_path_count 1 -format full -digits 1
    puts "--- latches"
    report_checks -path_delay max -to [all_registers -level_sensitive -data_pins] \
      -group_path_count 10 -endpoint_path_count 1 -format full -digits 1
    puts "--- outputs"
    report_checks -path_delay max -to [all_outputs] \
      -group_path_count 10 -endpoint_path_count 1 -format full -digits 1
    puts "--- gating"
    report_checks -path_delay max -path_group [list {gated clock}] \
      -group_path_count 10 -endpoint_path_count 1 -format full -digits 1
  }

  write_report hold_wc.rpt {
    report_checks -path_delay min -format slack_only -digits 1
  }

  # Unit port budgets. This comes last because it holds the gate latches open.
  source [file join [file dirname [info script]] unit_budget.tcl]
} else {
  # Hold at the fast corner
  write_report hold_bc.rpt {
    report_checks -path_delay min -format slack_only -digits 1
    report_checks -path_delay min -group_path_count 20 \
      -endpoint_path_count 1 -format full -digits 1
  }

  write_report setup_bc.rpt {
    report_checks -path_delay max -format slack_only -digits 1
  }
}
