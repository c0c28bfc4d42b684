# Correction and detection counters of the weight store (sae_weight_counters)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_weight_counters
export DESIGN_NICKNAME = weight_counters

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
