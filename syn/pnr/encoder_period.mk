# Period counter and crossings of the encoder (sae_encoder_period)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_encoder_period
export DESIGN_NICKNAME = encoder_period

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
