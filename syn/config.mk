# ============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# ============================================================================

export MVP_ROOT ?= $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Core count of the build, 4 for layout and 16 for full-size synthesis
MVP_NUM_CORES ?= 4

# Flow top, the whole block or one of its units
MVP_TOP ?= mvp_pcu

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM           = asap7
export DESIGN_NAME        = $(MVP_TOP)
export DESIGN_NICKNAME    = $(MVP_TOP)

MVP_SOURCES := $(shell grep -v -e '^[[:space:]]*//' -e '^+' $(MVP_ROOT)/rtl/mvp_pcu.f)
export VERILOG_FILES      = $(subst $${MVP_ROOT},$(MVP_ROOT),$(MVP_SOURCES))
export VERILOG_INCLUDE_DIRS = $(MVP_ROOT)/rtl
export VERILOG_TOP_PARAMS = $(PARAMS_$(MVP_TOP))
# mvp_clock_gate instantiates the PDK's integrated clock-gate cell
export VERILOG_DEFINES    = -D MVP_ASAP7_CELLS
export SDC_FILE           = $(MVP_ROOT)/syn/constraint.sdc

# Parameters of each top in the default build, as mvp_pcu sets them
PARAMS_mvp_pcu           = NUM_CORES $(MVP_NUM_CORES)
PARAMS_mvp_regfile       = NUM_CORES $(MVP_NUM_CORES) CURRENT_LIMIT_EN 1 RESIDENCY_EN 1
PARAMS_mvp_timebase      =
PARAMS_mvp_sensor_fe     =
PARAMS_mvp_droop_det     =
PARAMS_mvp_throttle_arb  = CURRENT_LIMIT_EN 1 RESIDENCY_EN 1
PARAMS_mvp_telemetry_in  = NUM_CORES $(MVP_NUM_CORES)
PARAMS_mvp_power_est     = NUM_CORES $(MVP_NUM_CORES)
PARAMS_mvp_func_eval     =
PARAMS_mvp_leak_current  = NUM_CORES $(MVP_NUM_CORES) CURRENT_LIMIT_EN 1
PARAMS_mvp_window_mon    = CURRENT_LIMIT_EN 1
PARAMS_mvp_held_set      = NUM_CORES $(MVP_NUM_CORES)
PARAMS_mvp_cap_ctrl      =
PARAMS_mvp_budget_alloc  = NUM_CORES $(MVP_NUM_CORES)
PARAMS_mvp_dvfs_seq      = NUM_CORES $(MVP_NUM_CORES)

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
export CORE_UTILIZATION   = $(or $(UTILIZATION_$(MVP_TOP)),45)
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY      = $(or $(PLACE_DENSITY_$(MVP_TOP)),0.60)

# The held set and the register file have more ports than cells to spare, so
# their die is sized for the pins along its edge rather than for the cells.
# The register file's cells are placed at a lower density, the setting of its
# clean route, which takes seven detailed-routing passes from about 5,800
# violations after the first.
UTILIZATION_mvp_held_set   = 10
UTILIZATION_mvp_regfile    = 12
PLACE_DENSITY_mvp_regfile  = 0.30

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# Hold is repaired to 25 ps and setup to 10 ps above zero, because the routed
# parasitics differ from the global-route estimate that the last repair uses
# (the first-release layout missed hold at the fast corner by 12 ps that way).
export HOLD_SLACK_MARGIN  = 25
export SETUP_SLACK_MARGIN = 10
