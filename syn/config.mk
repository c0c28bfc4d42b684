# ORFS design configuration for Sigtuna-AE on ASAP7

SAE_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# RTL from the shipped file lists (one level of -f nesting)
SAE_F_FILES := $(filter %.f,$(shell cat $(SAE_ROOT)/rtl/sae.f))
SAE_SOURCES := $(foreach list,$(SAE_F_FILES),$(shell cat $(SAE_ROOT)/$(list))) \
               $(filter %.sv,$(shell cat $(SAE_ROOT)/rtl/sae.f))

export PLATFORM          = asap7
export DESIGN_NAME      ?= sae_top
export DESIGN_NICKNAME  ?= sae_top
export VERILOG_FILES     = $(addprefix $(SAE_ROOT)/,$(SAE_SOURCES))
export SDC_FILE          = $(SAE_ROOT)/syn/constraints.sdc

# Default build
export VERILOG_TOP_PARAMS ?= CHANNELS 64 LATENT 16

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE    :=

# Yosys drops the RTL keep attribute on flops and latches and merges the
# copies of every triplicated register. This hook moves the attribute from
# each kept wire onto the cell that drives it.
export SYNTH_CANONICALIZE_TCL = $(SAE_ROOT)/syn/keep.tcl

# Corners: WC for setup, BC for hold
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Layout defaults, overridden per unit by the layout flow
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60

# Hold is repaired to a 20 ps margin, because a repair to 0 ps before routing
# ended up to 4.1 ps short at BC on the routed parasitics in several units
export HOLD_SLACK_MARGIN = 20
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*
