# One lane of requantization (sae_requant_lane), below the unit's stage gates
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_requant_lane
export DESIGN_NICKNAME = requant_lane

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# Without CRPR, like the whole unit, whose clock tree synthesis stopped in the
# CRPR search (see no_crpr.tcl), with the latency balancer kept
override export PLATFORM_TCL = $(SAE_ROOT)/syn/pnr/no_crpr.tcl
