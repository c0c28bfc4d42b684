# Read requests, tags and counts of the weight array port (sae_weight_port_ctrl)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_weight_port_ctrl
export DESIGN_NICKNAME = weight_port_ctrl

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
