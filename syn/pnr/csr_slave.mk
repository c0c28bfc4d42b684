# Slow-control child port, as in the calibration unit (sae_csr_slave)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_csr_slave
export DESIGN_NICKNAME = csr_slave

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
