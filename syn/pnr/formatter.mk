# Output formatter (sae_formatter)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_formatter
export DESIGN_NICKNAME = formatter

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
