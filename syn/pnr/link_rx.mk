# Link receiver (sae_link_rx), eight lanes at the default build
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_link_rx
export DESIGN_NICKNAME = link_rx

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
