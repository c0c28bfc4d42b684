# One lane of the link receiver (sae_link_lane)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_link_lane
export DESIGN_NICKNAME = link_lane

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
