# Port selection of one weight bank slice (sae_weight_slice_select), one of 80
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_weight_slice_select
export DESIGN_NICKNAME = weight_slice_select

# Sized for the 253 ports rather than the 277 cells, so the pins sit about four tracks apart
export CORE_UTILIZATION =
export DIE_AREA = 0 0 13 13
export CORE_AREA = 1.08 1.08 11.92 11.92
export PLACE_DENSITY = 0.30
