# ============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# ============================================================================

export MVP_ROOT ?= $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Core count of the build, 4 for layout and 16 for full-size synthesis
MVP_NUM_CORES ?= 4

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM           = asap7
export DESIGN_NAME        = mvp_pcu
export DESIGN_NICKNAME    = mvp_pcu

MVP_SOURCES := $(shell grep -v -e '^[[:space:]]*//' -e '^+' $(MVP_ROOT)/rtl/mvp_pcu.f)
export VERILOG_FILES      = $(subst $${MVP_ROOT},$(MVP_ROOT),$(MVP_SOURCES))
export VERILOG_INCLUDE_DIRS = $(MVP_ROOT)/rtl
export VERILOG_TOP_PARAMS = NUM_CORES $(MVP_NUM_CORES)
# mvp_clock_gate instantiates the PDK's integrated clock-gate cell
export VERILOG_DEFINES    = -D MVP_ASAP7_CELLS
export SDC_FILE           = $(MVP_ROOT)/syn/constraint.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =
# The evaluator's function tables are constant case statements, which Yosys
# infers as ROMs of 256 x 24 and 128 x 28 bits before mapping them to gates.
# The flow's memory check counts ROMs too, so its limit is the larger table.
export SYNTH_MEMORY_MAX_BITS = 6144

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------
export CORE_UTILIZATION   = 45
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY      = 0.60
