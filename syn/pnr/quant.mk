# Quantizer (sae_quant)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_quant
export DESIGN_NICKNAME = quant

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# OpenROAD's timing engine crashes in its CRPR search on this unit, in clock
# tree synthesis and in the final report, so every stage runs without CRPR
# (see no_crpr.tcl). The platform sets PLATFORM_TCL after us.
override export PLATFORM_TCL = $(SAE_ROOT)/syn/pnr/no_crpr.tcl

# The clock latency balancer stays on. Without it the gated bypass register's
# tree is about 200 ps deeper than the ungated flop that the port delays are
# measured from, and hold repair after clock tree synthesis gives up.
