# Slow-control child port, as in the calibration unit (sae_csr_slave)
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = sae_csr_slave
export DESIGN_NICKNAME = csr_slave

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# With the 20 ps hold margin, hold repair after clock tree synthesis stopped at
# the default limit of buffers (RSZ-0060), so the limit is raised to half the
# instance count (see hold_buffers.tcl). The platform sets PLATFORM_TCL after us.
override export PLATFORM_TCL = $(SAE_ROOT)/syn/pnr/hold_buffers.tcl
