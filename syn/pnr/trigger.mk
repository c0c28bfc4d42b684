# Trigger (sae_trigger)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_trigger
export DESIGN_NICKNAME = trigger

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
