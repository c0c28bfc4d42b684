# Layer-two hidden buffer of the encoder (sae_encoder_hidden)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_encoder_hidden
export DESIGN_NICKNAME = encoder_hidden

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
