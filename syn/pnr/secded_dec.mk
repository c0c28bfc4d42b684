# SECDED decoder of one slice in the weight array port (sae_secded_dec)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_secded_dec
export DESIGN_NICKNAME = secded_dec

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
