# Platform settings, then a timing repair that may add hold buffers up to half
# the instance count rather than the default fifth. A small unit whose inputs
# all reach flops straight from its ports needs more buffers for the 20 ps hold
# margin than the default allows.
source $::env(PLATFORM_DIR)/liberty_suppressions.tcl
if { [info commands sae_repair_timing] eq "" } {
  rename repair_timing sae_repair_timing
  proc repair_timing { args } {
    sae_repair_timing {*}$args -max_buffer_percent 50
  }
}
