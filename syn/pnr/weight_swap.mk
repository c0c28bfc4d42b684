# Bank roles of the weight store's swap (sae_weight_swap)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_weight_swap
export DESIGN_NICKNAME = weight_swap

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
