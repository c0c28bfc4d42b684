# Input registers of the bypass (sae_bypass_input)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_bypass_input
export DESIGN_NICKNAME = bypass_input

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
