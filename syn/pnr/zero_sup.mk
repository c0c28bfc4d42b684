# Zero suppression of the bypass (sae_zero_sup)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_zero_sup
export DESIGN_NICKNAME = zero_sup

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
