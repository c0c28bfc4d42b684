# Operand registers and zero flags of the encoder array (sae_encoder_operands)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_encoder_operands
export DESIGN_NICKNAME = encoder_operands

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
