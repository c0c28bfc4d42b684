# Schedule sequencer of the encoder array (sae_encoder_seq)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_encoder_seq
export DESIGN_NICKNAME = encoder_seq

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
