# Trigger (sae_trigger)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_trigger
export DESIGN_NICKNAME = trigger

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# Without CRPR, like quant and for the same crash in clock tree synthesis
# (see no_crpr.tcl), with the latency balancer kept
override export PLATFORM_TCL = $(SAE_ROOT)/syn/pnr/no_crpr.tcl
