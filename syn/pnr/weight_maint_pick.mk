# Maintenance read word pick of one weight bank (sae_weight_maint_pick), one of two
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_weight_maint_pick
export DESIGN_NICKNAME = weight_maint_pick

# Sized for the 2,960 ports rather than the cells, so the pins sit about four tracks apart
export CORE_UTILIZATION =
export DIE_AREA = 0 0 142 142
export CORE_AREA = 1.08 1.08 140.92 140.92
export PLACE_DENSITY = 0.30
