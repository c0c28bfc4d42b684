# Slow-control decoder with its queues (sae_axil_decoder)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_axil_decoder
export DESIGN_NICKNAME = axil_decoder

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
