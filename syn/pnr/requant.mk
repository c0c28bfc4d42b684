# Requantization (sae_requant)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_requant
export DESIGN_NICKNAME = requant

# The 812 ports take about a fifth of the pin slots of a 45 % square, so the cells set the die
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# OpenROAD's timing engine stops in its CRPR search under latch borrowing on
# this unit in clock tree synthesis, on several threads and on one, so every
# stage runs without CRPR (see no_crpr.tcl). The platform sets PLATFORM_TCL
# after us. The clock latency balancer stays on, as for quant.
override export PLATFORM_TCL = $(SAE_ROOT)/syn/pnr/no_crpr.tcl
