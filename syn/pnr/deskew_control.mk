# Read schedule, crossing start and lane stream of the deskew buffer (sae_deskew_control)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_deskew_control
export DESIGN_NICKNAME = deskew_control

# Sized for the 1,682 ports rather than the cells, so the pins sit about three tracks apart
export CORE_UTILIZATION =
export DIE_AREA = 0 0 64 64
export CORE_AREA = 1.08 1.08 62.92 62.92
export PLACE_DENSITY = 0.40
