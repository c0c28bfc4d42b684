# Slow-control child of the weight store (sae_weight_csr)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_weight_csr
export DESIGN_NICKNAME = weight_csr

# Sized for the 3,118 ports rather than the cells, so the pins sit about four tracks apart
export CORE_UTILIZATION =
export DIE_AREA = 0 0 140 140
export CORE_AREA = 1.08 1.08 138.92 138.92
export PLACE_DENSITY = 0.30
