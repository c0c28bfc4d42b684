# Lane alignment of the link receiver (sae_link_align)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_link_align
export DESIGN_NICKNAME = link_align

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
