# Write decode and write bus branches of one weight bank (sae_weight_bank_decode), one of two
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_weight_bank_decode
export DESIGN_NICKNAME = weight_bank_decode

# Sized for the 696 ports rather than the cells, so the pins sit about four tracks apart
export CORE_UTILIZATION =
export DIE_AREA = 0 0 35 35
export CORE_AREA = 1.08 1.08 33.92 33.92
export PLACE_DENSITY = 0.40
