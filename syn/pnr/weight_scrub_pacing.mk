# Scrub pacing of the weight store on the free clock (sae_weight_scrub_pacing)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_weight_scrub_pacing
export DESIGN_NICKNAME = weight_scrub_pacing

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
