# Maintenance pipeline of the weight store (sae_weight_maintenance)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_weight_maintenance
export DESIGN_NICKNAME = weight_maintenance

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
