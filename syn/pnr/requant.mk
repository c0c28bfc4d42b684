# Requantization (sae_requant)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_requant
export DESIGN_NICKNAME = requant

# The 812 ports take about a fifth of the pin slots of a 45 % square, so the cells set the die
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# Without CRPR, like quant and for the same crash in clock tree synthesis
# (see no_crpr.tcl), with the latency balancer kept
override export PLATFORM_TCL = $(SAE_ROOT)/syn/pnr/no_crpr.tcl
