# Result booking, payload and result register of the bypass (sae_bypass_booking)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_bypass_booking
export DESIGN_NICKNAME = bypass_booking

# Sized for the 1,608 ports rather than the cells, so the pins sit about three tracks apart
export CORE_UTILIZATION =
export DIE_AREA = 0 0 60 60
export CORE_AREA = 1.08 1.08 58.92 58.92
export PLACE_DENSITY = 0.30
