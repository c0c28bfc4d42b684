# Register file at its default 16 words of 72 bits (sae_regfile)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_regfile
export DESIGN_NICKNAME = regfile

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
