# Bias read-ahead of requantization (sae_requant_readahead)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_requant_readahead
export DESIGN_NICKNAME = requant_readahead

# The 1,282 ports take about half of the pin slots of a 45 % square, so the cells set the die
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# Without CRPR, like the whole unit, whose clock tree synthesis stopped in the
# CRPR search (see no_crpr.tcl), with the latency balancer kept
override export PLATFORM_TCL = $(SAE_ROOT)/syn/pnr/no_crpr.tcl
