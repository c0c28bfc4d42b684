# Maintenance pipeline of the weight store (sae_weight_maintenance)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_weight_maintenance
export DESIGN_NICKNAME = weight_maintenance

# The 424 ports take under a quarter of the pin slots of a 45 % square, so the cells set the die
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
