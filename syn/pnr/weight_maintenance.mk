# Maintenance pipeline of the weight store (sae_weight_maintenance)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_weight_maintenance
export DESIGN_NICKNAME = weight_maintenance

# Sized for the 6,034 ports rather than the cells, so the pins sit about three tracks apart
export CORE_UTILIZATION =
export DIE_AREA = 0 0 220 220
export CORE_AREA = 1.08 1.08 218.92 218.92
export PLACE_DENSITY = 0.20
