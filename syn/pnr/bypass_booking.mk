# Result booking, payload and result register of the bypass (sae_bypass_booking)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_bypass_booking
export DESIGN_NICKNAME = bypass_booking

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
