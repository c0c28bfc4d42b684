# Requantization (sae_requant)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_requant
export DESIGN_NICKNAME = requant

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
