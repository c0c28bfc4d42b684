# Deskew buffer (sae_deskew), whole, at the default build
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_deskew
export DESIGN_NICKNAME = deskew

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
