# Slice decode and shared bus branches of one weight bank (sae_weight_bank_decode), one of two
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_weight_bank_decode
export DESIGN_NICKNAME = weight_bank_decode

# Sized for the 955 ports rather than the cells, so the pins sit about four tracks apart
export CORE_UTILIZATION =
export DIE_AREA = 0 0 45 45
export CORE_AREA = 1.08 1.08 43.92 43.92
export PLACE_DENSITY = 0.40
