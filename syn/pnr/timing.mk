# Timing unit (sae_timing)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_timing
export DESIGN_NICKNAME = timing

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
