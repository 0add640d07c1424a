# =============================================================================
# config.mk : OpenROAD flow settings for pdm_top on ASAP7
# =============================================================================

PDM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM                = asap7
export DESIGN_NAME             = pdm_top
export DESIGN_NICKNAME         = pdm_top

export VERILOG_FILES           = $(addprefix $(PDM_ROOT)/,$(filter-out +%,$(shell cat $(PDM_ROOT)/rtl/pdm_top.f)))
export VERILOG_INCLUDE_DIRS    = $(PDM_ROOT)/rtl/include
export SDC_FILE                = $(PDM_ROOT)/syn/constraints.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND      = slang
export SYNTH_ARGS              = -noabc
export ADDER_MAP_FILE          =

# Every module keeps its boundary, so that cells can be counted per unit.
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0

export NUM_CORES              := $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------
# The RAM wrapper picks these by size, so the simulation models stay out of
# VERILOG_FILES and the Liberty views stand in for them.
PDM_MACROS                     = fakeregfile_128x64 \
                                 fakeregfile_64x64

export ADDITIONAL_LEFS         = $(foreach m,$(PDM_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS         = $(foreach m,$(PDM_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY         = fake.*
export MACRO_PLACE_HALO        = 2 2

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER                  = WC
export CORNERS                 = WC BC
export WC_LIB_FILES            = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES            = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
