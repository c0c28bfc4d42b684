# Control of the deskew buffer (sae_deskew_control), below the unit clock gate
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_deskew_control
export DESIGN_NICKNAME = deskew_control

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
