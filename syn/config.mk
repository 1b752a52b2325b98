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
# One rule sizes every unit's die and sets its placement density
# (syn/die_rule.tcl). The die holds the cells at 45% utilization unless the
# unit's ports need a longer edge: each port bit gets 1.3 places for a pin,
# which the register file (4,151 port bits) and the capping controller's
# first run (2,330 port bits, PPL-0024 at 45%) need. A die sized for its pins
# places its cells at their share of the core plus 0.17, so that they spread
# toward the pins, and never above 0.60. This is the setting with which the
# register file routed clean at 12% and 0.30 in seven detailed-routing passes.
export MVP_UTILIZATION    = 45
export MVP_PIN_SLOTS      = 1.3
export MVP_PLACE_DENSITY  = 0.60
export MVP_DENSITY_ADD    = 0.17
export CORE_UTILIZATION   = $(MVP_UTILIZATION)
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY      = $(MVP_PLACE_DENSITY)
export PRE_FLOORPLAN_TCL  = $(MVP_ROOT)/syn/die_rule.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(MVP_ROOT)/syn/die_rule.tcl
export PRE_GLOBAL_PLACE_TCL = $(MVP_ROOT)/syn/die_rule.tcl

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# Hold is repaired to 25 ps and setup to 10 ps above zero, because the routed
# parasitics differ from the global-route estimate that the last repair uses
# (the first-release layout missed hold at the fast corner by 12 ps that way).
export HOLD_SLACK_MARGIN  = 25
export SETUP_SLACK_MARGIN = 10
