# Timing unit (sae_timing)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_timing
export DESIGN_NICKNAME = timing

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# OpenROAD's timing engine stopped (signal 6 in sta::Latches::latchRequired)
# in the repair after global routing, under the borrowing of a clock-gate
# latch, so every stage runs without CRPR (see no_crpr.tcl), with the latency
# balancer kept. The platform sets PLATFORM_TCL after us.
override export PLATFORM_TCL = $(SAE_ROOT)/syn/pnr/no_crpr.tcl
