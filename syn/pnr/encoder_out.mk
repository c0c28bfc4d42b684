# Final accumulators and acc beat serializer of the encoder (sae_encoder_out)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_encoder_out
export DESIGN_NICKNAME = encoder_out

# The 984 ports take under half of the pin slots of a 45 % square, so the cells set the die
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
