# Eight-entry sort at the head of the bypass top-12 tree (sae_sort8)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_sort8
export DESIGN_NICKNAME = sort8

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
