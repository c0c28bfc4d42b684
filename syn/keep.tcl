# Keep the drivers of kept wires
#
# The frontend puts (* keep *) on the wire only, and opt_merge then merges
# identical flops and latches. Copying the attribute onto the driving cell
# keeps every copy of sae_tmr_reg, sae_reset_sync and sae_clock_gate. The
# wire attribute is then dropped, since a kept wire keeps a dangling inverter
# after every flop that has only an inverted output.
setattr -set keep 1 a:keep %ci1 t:* %i
setattr -unset keep w:* a:keep %i

# Laid-out modules
source [file join [file dirname [info script]] units.tcl]
if {![llength $unit_modules]} {
  error "keep.tcl: no DESIGN_NAME in syn/pnr/*.mk"
}

# Keep the units and the laid-out modules
#
# The frontend names each module after its definition and its first instance
# (sae_regfile$sae_top.u_formatter.u_enc_buf), so the units are the modules one
# level below the top, and the definition is the name up to the first dollar.
# Keeping the units lets the reports count cells per unit, small units
# included. Every laid-out module stays a module of its own, so the netlist
# has the ports that its layout was timed with.
set top $::env(DESIGN_NAME)
foreach module [tee -q -s result.string select -list-mod *] {
  set unit [regexp "^\[^\$\]+\\\$${top}\\.\[^.\]+\$" $module]
  set part [expr {[regexp {^([^$]+)\$} $module -> definition] && $definition in $unit_modules}]
  if {$unit || $part} {
    rtlil::set_attr -mod -uint $module keep_hierarchy 1
  }
}
