# Keep the drivers of kept wires
#
# The frontend puts (* keep *) on the wire only, and opt_merge then merges
# identical flops and latches. Copying the attribute onto the driving cell
# keeps every copy of sae_tmr_reg, sae_reset_sync and sae_clock_gate. The
# wire attribute is then dropped, since a kept wire keeps a dangling inverter
# after every flop that has only an inverted output.
setattr -set keep 1 a:keep %ci1 t:* %i
setattr -unset keep w:* a:keep %i

# Keep the units
#
# The frontend names each module after its first instance, so the units are
# the modules one level below the top. Keeping them lets the reports count
# cells per unit, small units included.
set top $::env(DESIGN_NAME)
foreach module [tee -q -s result.string select -list-mod *] {
  if {[regexp "^\[^\$\]+\\\$${top}\\.\[^.\]+\$" $module]} {
    setattr -mod -set keep_hierarchy 1 $module
  }
}
