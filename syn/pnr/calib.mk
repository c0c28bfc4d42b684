# Calibration (sae_calib), whole, at the default build
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_calib
export DESIGN_NICKNAME = calib

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
