# One slice of the weight array port with its decoder (sae_weight_port_slice), one of 40
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_weight_port_slice
export DESIGN_NICKNAME = weight_port_slice

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
