# ============================================================================
# Makefile : synthesis and layout through OpenROAD-flow-scripts
# ============================================================================

export MVP_ROOT ?= $(abspath ..)
BUILD     ?= $(MVP_ROOT)/build
FLOW_HOME ?= /opt/orfs/flow
JOBS      ?= $(shell nproc)

CONFIG    := $(MVP_ROOT)/syn/config.mk
ORFS       = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CONFIG) NUM_CORES=$(JOBS)
FLOW_PATH := asap7/mvp_pcu/base

SYNTH_WORK := $(BUILD)/synth
PNR_WORK   := $(BUILD)/pnr
NETLIST_WORK := $(BUILD)/netlist-4

# Library list of one corner, as the flow resolves it
flow_libs = $(shell MAKEFLAGS= make -s -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CONFIG) \
              WORK_HOME=$(1) print-$(2)_LIB_FILES | sed -n 's/^$(2)_LIB_FILES: //p')

.PHONY: synth gates

# ----------------------------------------------------------------------------
# Full-size synthesis, timed at the slow corner
# ----------------------------------------------------------------------------
# Each unit that mvp_pcu instantiates is kept as a module and flattened
# inside, so that ABC maps each unit on its own, as its layout does. One flat
# ABC run over the whole 16-core design maps most adders and compares as
# ripple chains, which miss the clock by over 2 ns in paths that meet it by a
# wide margin when their unit is mapped alone. The units are named from the
# elaborated design, where each instance has a module of its own. The flow
# keeps every module above SYNTH_MINIMUM_KEEP_SIZE as well, so that size is
# set past any module to keep the units alone.
SYNTH_CANON := $(SYNTH_WORK)/results/$(FLOW_PATH)/1_1_yosys_canonicalize.rtlil
unit_modules = awk -v units="$(UNITS)" \
  'BEGIN { n = split(units, u, " "); for (i = 1; i <= n; i++) want[u[i]] = 1 } \
   $$1 == "module" { name = substr($$2, 2); base = substr(name, 1, index(name, "$$") - 1); \
                     if (base in want) printf "%s ", name }' $(1)

define synth_netlist
	mkdir -p $(SYNTH_WORK)
	cd $(SYNTH_WORK) && $(ORFS) WORK_HOME=$(SYNTH_WORK) MVP_NUM_CORES=16 $(SYNTH_CANON)
	cd $(SYNTH_WORK) && SYNTH_KEEP_MODULES="$$($(call unit_modules,$(SYNTH_CANON)))" \
	  && test -n "$$SYNTH_KEEP_MODULES" && export SYNTH_KEEP_MODULES \
	  && $(ORFS) WORK_HOME=$(SYNTH_WORK) MVP_NUM_CORES=16 \
	  SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=1000000000 synth
endef

synth:
	$(synth_netlist)
	cd $(SYNTH_WORK) && \
	  MVP_LIBS="$(call flow_libs,$(SYNTH_WORK),WC)" \
	  MVP_NETLIST=$(SYNTH_WORK)/results/$(FLOW_PATH)/1_2_yosys.v \
	  MVP_SDC=$(MVP_ROOT)/syn/constraint.sdc \
	  MVP_REPORT=$(SYNTH_WORK)/reports/$(FLOW_PATH)/synth_timing.rpt \
	  sta -no_splash -exit $(MVP_ROOT)/syn/synth_timing.tcl | tee synth_timing.log
	grep -q '^synth-pass' $(SYNTH_WORK)/synth_timing.log

# ----------------------------------------------------------------------------
# Generic gates per unit
# ----------------------------------------------------------------------------
gates:
	mkdir -p $(BUILD)/gates
	cd $(BUILD)/gates && yosys -q -l gates.log -c $(MVP_ROOT)/syn/gates.tcl

# ----------------------------------------------------------------------------
# Layout unit by unit at NUM_CORES = 4, checked at both corners
# ----------------------------------------------------------------------------
# The 4-core block is past the size at which the requirements allow layout
# unit by unit, and its whole layout needs nearly all of the machine's memory
# in detailed routing. Each unit is the flow's top in turn, with this
# config.mk and constraint.sdc. Units run two at a time, largest first.
UNITS := mvp_budget_alloc mvp_regfile mvp_cap_ctrl mvp_leak_current \
         mvp_dvfs_seq mvp_power_est mvp_telemetry_in mvp_window_mon \
         mvp_func_eval mvp_held_set mvp_sensor_fe mvp_throttle_arb \
         mvp_droop_det mvp_timebase
UNIT  ?=
PNR_UNITS  = $(if $(UNIT),$(UNIT),$(UNITS))
PNR_JOBS  ?= 2
PNR_CORES ?= 4

# The allocator and the register file each take 10 to 13 GB in detailed
# routing, so they run one after the other in a lane of their own, and the
# other units share the remaining PNR_JOBS - 1 lanes.
LARGE_UNITS := mvp_budget_alloc mvp_regfile
PNR_LARGE    = $(filter $(LARGE_UNITS),$(PNR_UNITS))
PNR_SMALL    = $(filter-out $(LARGE_UNITS),$(PNR_UNITS))
PNR_VARS     = BUILD=$(BUILD) PNR_CORES=$(PNR_CORES)

# The flow wants its own cores flag, so each unit run gets it explicitly
unit_flow = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CONFIG) \
              NUM_CORES=$(PNR_CORES) MVP_TOP=$(1) WORK_HOME=$(PNR_WORK)/$(1)

.PHONY: pnr pnr-flows pnr-report pnr-unit-%

# The report runs even after a failed flow, so every unit gets its line
pnr:
	$(MAKE) --no-print-directory pnr-flows UNIT="$(UNIT)"; flows=$$?; \
	$(MAKE) --no-print-directory pnr-report UNIT="$(UNIT)" && exit $$flows

pnr-flows:
	( status=0; for unit in $(PNR_LARGE); do \
	    MAKEFLAGS= $(MAKE) --no-print-directory $(PNR_VARS) pnr-unit-$$unit || status=1; \
	  done; exit $$status ) & large=$$!; \
	status=0; \
	if [ -n "$(PNR_SMALL)" ]; then \
	  printf '%s\n' $(PNR_SMALL) \
	    | MAKEFLAGS= xargs -P $$(( $(PNR_JOBS) > 1 ? $(PNR_JOBS) - 1 : 1 )) -I '{}' \
	      $(MAKE) --no-print-directory $(PNR_VARS) pnr-unit-'{}' || status=1; \
	fi; \
	wait $$large || status=1; exit $$status

pnr-unit-%:
	mkdir -p $(PNR_WORK)/$*
	cd $(PNR_WORK)/$* && $(call unit_flow,$*) > $(PNR_WORK)/$*/flow.log 2>&1 \
	  || { echo "pnr-fail: $* flow stopped, see $(PNR_WORK)/$*/flow.log"; exit 1; }

# One line per unit, and a failure for any unit without a clean result
pnr-report:
	rm -f $(PNR_WORK)/pnr_signoff.log
	status=0; for unit in $(PNR_UNITS); do \
	  work=$(PNR_WORK)/$$unit; \
	  MVP_UNIT=$$unit \
	  MVP_WC_LIBS="$(call flow_libs,$(PNR_WORK),WC)" \
	  MVP_BC_LIBS="$(call flow_libs,$(PNR_WORK),BC)" \
	  MVP_RESULTS=$$work/results/asap7/$$unit/base \
	  MVP_LOGS=$$work/logs/asap7/$$unit/base \
	  openroad -no_splash -exit $(MVP_ROOT)/syn/pnr_signoff.tcl \
	    > $$work/pnr_signoff.log 2>&1; \
	  grep -h '^pnr-' $$work/pnr_signoff.log | tee -a $(PNR_WORK)/pnr_signoff.log; \
	  grep -q "^pnr-pass: $$unit" $$work/pnr_signoff.log || status=1; \
	done; exit $$status

# ----------------------------------------------------------------------------
# Port budgets of the units from the 4-core netlist with the hierarchy kept
# ----------------------------------------------------------------------------
BUDGET_WORK := $(BUILD)/port-budgets

.PHONY: port-budgets

port-budgets:
	mkdir -p $(BUDGET_WORK)
	cd $(BUDGET_WORK) && $(ORFS) WORK_HOME=$(BUDGET_WORK) MVP_NUM_CORES=4 \
	  SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0 synth
	cd $(BUDGET_WORK) && \
	  MVP_WC_LIBS="$(call flow_libs,$(BUDGET_WORK),WC)" \
	  MVP_BC_LIBS="$(call flow_libs,$(BUDGET_WORK),BC)" \
	  MVP_NETLIST=$(BUDGET_WORK)/results/$(FLOW_PATH)/1_2_yosys.v \
	  MVP_SDC=$(MVP_ROOT)/syn/constraint.sdc \
	  MVP_OUT=$(MVP_ROOT)/syn/unit_budgets.tcl \
	  sta -no_splash -exit $(MVP_ROOT)/syn/port_budgets.tcl | tee port_budgets.log
	grep -q '^port-budgets-pass' $(BUDGET_WORK)/port_budgets.log

# ----------------------------------------------------------------------------
# Cells per unit of the full-size synthesis
# ----------------------------------------------------------------------------
# make synth keeps every unit, so its netlist gives each unit's cells
# directly. The flow's synthesis step is skipped when its netlist is already
# there.
.PHONY: synth-hier

synth-hier:
	$(synth_netlist)
	cd $(SYNTH_WORK) && \
	  MVP_LIBS="$(call flow_libs,$(SYNTH_WORK),WC)" \
	  MVP_NETLIST=$(SYNTH_WORK)/results/$(FLOW_PATH)/1_2_yosys.v \
	  yosys -q -l cells.log -c $(MVP_ROOT)/syn/cells.tcl
	python3 $(MVP_ROOT)/syn/cells.py $(SYNTH_WORK)/cells.json | tee $(SYNTH_WORK)/cells.txt
	grep -q '^cells-pass' $(SYNTH_WORK)/cells.txt

# ----------------------------------------------------------------------------
# Synthesized 4-core netlist
# ----------------------------------------------------------------------------
GLS_WORK     := $(BUILD)/gls
GLS_NETLIST  := $(NETLIST_WORK)/results/$(FLOW_PATH)/1_2_yosys.v
CELL_MODELS   = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: netlist-4 gls gls-top

netlist-4:
	mkdir -p $(NETLIST_WORK)
	cd $(NETLIST_WORK) && $(ORFS) WORK_HOME=$(NETLIST_WORK) synth

# ----------------------------------------------------------------------------
# Netlist from unknown state in Icarus
# ----------------------------------------------------------------------------
gls: netlist-4
	mkdir -p $(GLS_WORK)
	iverilog -g2012 -s tb_gls -o $(GLS_WORK)/tb_gls.vvp -I$(MVP_ROOT)/rtl \
	  $(MVP_ROOT)/rtl/mvp_pkg.sv $(MVP_ROOT)/syn/tb_gls.sv \
	  $(GLS_NETLIST) $(CELL_MODELS)
	vvp -n $(GLS_WORK)/tb_gls.vvp | tee $(GLS_WORK)/gls.log
	grep -q '^gls-pass' $(GLS_WORK)/gls.log

# ----------------------------------------------------------------------------
# Netlist under the top-level C++ harness in Verilator
# ----------------------------------------------------------------------------
# The harness is built unchanged around the netlist in place of the RTL. The
# netlist is the default build at four cores, so the harness is told the same
# configuration. The combinational cells are the platform's. The sequential
# cells come from seq_cells_verilator.v instead, because Verilator updates the
# platform's UDP flops with blocking assignments and flop-to-flop paths race.
# A sequential cell missing from that file stops the build.
GLS_TOP_WORK  := $(BUILD)/gls-top
GLS_TOP_TESTS ?= dvfs_targets,droop_rail,rail_targets_order,control_cap_throttle_cycle
GLS_TOP_SEED  ?= 1
HARNESS_DIR   := $(MVP_ROOT)/dv/top
GLS_TOP_CELLS  = $(filter-out %_SEQ_RVT_TT_220101.v,$(CELL_MODELS)) \
                 $(MVP_ROOT)/syn/seq_cells_verilator.v

GLS_TOP_VFLAGS := --cc --exe --build --assert --x-assign unique --x-initial unique \
                  -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD \
                  --timescale 1ns/1ps -j 2 \
                  -CFLAGS "-O1 -std=c++17 -I$(HARNESS_DIR) -I$(MVP_ROOT)/sw" \
                  -CFLAGS "-DMVP_NUM_CORES=4 -DMVP_CURRENT_LIMIT_EN=1 -DMVP_RESIDENCY_EN=1 -DMVP_CORE_RAIL_EN=1"

gls-top: netlist-4
	mkdir -p $(GLS_TOP_WORK)
	verilator $(GLS_TOP_VFLAGS) --top-module mvp_pcu --Mdir $(GLS_TOP_WORK) -o Vmvp_pcu \
	  $(GLS_NETLIST) $(GLS_TOP_CELLS) $(wildcard $(HARNESS_DIR)/*.cpp) > $(GLS_TOP_WORK)/build.log 2>&1 \
	  || { tail -40 $(GLS_TOP_WORK)/build.log; exit 1; }
	$(GLS_TOP_WORK)/Vmvp_pcu +verilator+rand+reset+2 +verilator+seed+$(GLS_TOP_SEED) \
	  +test=$(GLS_TOP_TESTS) | tee $(GLS_TOP_WORK)/gls-top.log
	grep -q '^SUMMARY [1-9][0-9]* tests run, 0 failed' $(GLS_TOP_WORK)/gls-top.log
