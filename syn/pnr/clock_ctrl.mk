# Clock controller and global registers (sae_clock_ctrl)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_clock_ctrl
export DESIGN_NICKNAME = clock_ctrl

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
