# Bank clear after reset (sae_weight_init)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_weight_init
export DESIGN_NICKNAME = weight_init

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
