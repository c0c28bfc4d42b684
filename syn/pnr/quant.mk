# Quantizer (sae_quant)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_quant
export DESIGN_NICKNAME = quant

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
