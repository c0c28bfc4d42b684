# Slow-control child of the weight store (sae_weight_csr)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_weight_csr
export DESIGN_NICKNAME = weight_csr

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
