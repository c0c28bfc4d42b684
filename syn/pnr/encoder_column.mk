# One column of the encoder array (sae_encoder_column), eight MACs
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_encoder_column
export DESIGN_NICKNAME = encoder_column

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
