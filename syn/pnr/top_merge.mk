# One merge node of the bypass top-12 tree (sae_top_merge)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_top_merge
export DESIGN_NICKNAME = top_merge

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
