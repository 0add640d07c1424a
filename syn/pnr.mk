# =============================================================================
# pnr.mk : OpenROAD flow settings for one unit on ASAP7
# =============================================================================

PDM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# A unit can be laid out from the RTL of another checkout with these settings.
PDM_RTL_ROOT          ?= $(PDM_ROOT)

# -----------------------------------------------------------------------------
# Unit and size
# -----------------------------------------------------------------------------
PDM_UNIT              ?= pdm_arb

# Top parameters of a unit laid out at a reduced size, as name and value pairs.
# The scheduler keeps its eight channel-pool entries and eight of its 24 host
# entries.
PNR_PARAMS_pdm_sched  ?= ENTRIES 16 CHAN_ENTRIES 8
# The DFI unit keeps two of its eight merge lines and eight of its 32 entries.
PNR_PARAMS_pdm_dfi    ?= ENTRIES 8 MERGE_LINES 2

export PLATFORM                = asap7
export DESIGN_NAME             = $(PDM_UNIT)
export DESIGN_NICKNAME         = $(PDM_UNIT)

export VERILOG_TOP_PARAMS      = $(PNR_PARAMS_$(PDM_UNIT))

export VERILOG_FILES           = $(addprefix $(PDM_RTL_ROOT)/,$(filter-out +%,$(shell cat $(PDM_RTL_ROOT)/rtl/pdm_top.f)))
export VERILOG_INCLUDE_DIRS    = $(PDM_RTL_ROOT)/rtl/include
export SDC_FILE                = $(PDM_ROOT)/syn/pnr.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND      = slang
export SYNTH_ARGS              = -noabc
export ADDER_MAP_FILE          =

export NUM_CORES              ?= 2

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------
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

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
# The units of about 30,000 cells and more start at a lower utilization, so
# that the detail router has room for pin access; the first attempts at
# pdm_port and pdm_timing at 40 % left thousands of violations after the
# router's first passes.
PNR_UTIL_pdm_port     ?= 30
PNR_UTIL_pdm_sched    ?= 30
PNR_UTIL_pdm_timing   ?= 30
PNR_UTIL_pdm_dfi      ?= 30
PNR_UTIL_pdm_regs     ?= 30

export CORE_UTILIZATION       ?= $(if $(PNR_UTIL_$(PDM_UNIT)),$(PNR_UTIL_$(PDM_UNIT)),40)
export CORE_ASPECT_RATIO       = 1
export PLACE_DENSITY_LB_ADDON ?= 0.20

# Every setup and hold violation is repaired, not only the worst ones.
export TNS_END_PERCENT         = 100
