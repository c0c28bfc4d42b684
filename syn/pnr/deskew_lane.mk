# One lane of the deskew buffer (sae_deskew_lane), below the unit clock gate
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_deskew_lane
export DESIGN_NICKNAME = deskew_lane

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
