# Read schedule, crossing start and lane stream of the deskew buffer (sae_deskew_control)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_deskew_control
export DESIGN_NICKNAME = deskew_control

# Sized for the 1,682 ports rather than the cells, with the pins a little over two tracks apart,
# because the lane select runs straight from the read data pins to the beat pins
export CORE_UTILIZATION =
export DIE_AREA = 0 0 50 50
export CORE_AREA = 1.08 1.08 48.92 48.92
export PLACE_DENSITY = 0.50
