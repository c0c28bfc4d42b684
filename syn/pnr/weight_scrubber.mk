# Scrub address walk of the weight store (sae_weight_scrubber)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_weight_scrubber
export DESIGN_NICKNAME = weight_scrubber

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
