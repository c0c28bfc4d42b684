# One ten-word weight slice of a weight bank with its write choice (sae_weight_bank_slice), one of 64
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_weight_bank_slice
export DESIGN_NICKNAME = weight_bank_slice

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
