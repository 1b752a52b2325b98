# ============================================================================
# Makefile : synthesis and layout through OpenROAD-flow-scripts
# ============================================================================

MVP_ROOT  ?= $(abspath ..)
BUILD     ?= $(MVP_ROOT)/build
FLOW_HOME ?= /opt/orfs/flow
JOBS      ?= $(shell nproc)

CONFIG    := $(MVP_ROOT)/syn/config.mk
ORFS       = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CONFIG) NUM_CORES=$(JOBS)
FLOW_PATH := asap7/mvp_pcu/base

SYNTH_WORK := $(BUILD)/synth
PNR_WORK   := $(BUILD)/pnr

# Library list of one corner, as the flow resolves it
flow_libs = $(shell MAKEFLAGS= make -s -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CONFIG) \
              WORK_HOME=$(1) print-$(2)_LIB_FILES | sed -n 's/^$(2)_LIB_FILES: //p')

.PHONY: synth pnr

# ----------------------------------------------------------------------------
# Full-size synthesis, timed at the slow corner
# ----------------------------------------------------------------------------
synth:
	mkdir -p $(SYNTH_WORK)
	cd $(SYNTH_WORK) && $(ORFS) WORK_HOME=$(SYNTH_WORK) MVP_NUM_CORES=16 synth
	cd $(SYNTH_WORK) && \
	  MVP_LIBS="$(call flow_libs,$(SYNTH_WORK),WC)" \
	  MVP_NETLIST=$(SYNTH_WORK)/results/$(FLOW_PATH)/1_2_yosys.v \
	  MVP_SDC=$(MVP_ROOT)/syn/constraint.sdc \
	  MVP_REPORT=$(SYNTH_WORK)/reports/$(FLOW_PATH)/synth_timing.rpt \
	  sta -no_splash -exit $(MVP_ROOT)/syn/synth_timing.tcl | tee synth_timing.log
	grep -q '^synth-pass' $(SYNTH_WORK)/synth_timing.log

# ----------------------------------------------------------------------------
# Layout at NUM_CORES = 4, checked at both corners
# ----------------------------------------------------------------------------
pnr:
	mkdir -p $(PNR_WORK)
	cd $(PNR_WORK) && $(ORFS) WORK_HOME=$(PNR_WORK)
	cd $(PNR_WORK) && \
	  MVP_WC_LIBS="$(call flow_libs,$(PNR_WORK),WC)" \
	  MVP_BC_LIBS="$(call flow_libs,$(PNR_WORK),BC)" \
	  MVP_RESULTS=$(PNR_WORK)/results/$(FLOW_PATH) \
	  MVP_LOGS=$(PNR_WORK)/logs/$(FLOW_PATH) \
	  openroad -no_splash -exit $(MVP_ROOT)/syn/pnr_signoff.tcl | tee pnr_signoff.log
	grep -q '^pnr-pass' $(PNR_WORK)/pnr_signoff.log

# ----------------------------------------------------------------------------
# Synthesized netlist from unknown state in Icarus
# ----------------------------------------------------------------------------
GLS_WORK    := $(BUILD)/gls
CELL_MODELS  = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
               $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: gls

gls:
	mkdir -p $(PNR_WORK) $(GLS_WORK)
	cd $(PNR_WORK) && $(ORFS) WORK_HOME=$(PNR_WORK) synth
	iverilog -g2012 -s tb_gls -o $(GLS_WORK)/tb_gls.vvp -I$(MVP_ROOT)/rtl \
	  $(MVP_ROOT)/rtl/mvp_pkg.sv $(MVP_ROOT)/syn/tb_gls.sv \
	  $(PNR_WORK)/results/$(FLOW_PATH)/1_2_yosys.v $(CELL_MODELS)
	vvp -n $(GLS_WORK)/tb_gls.vvp | tee $(GLS_WORK)/gls.log
	grep -q '^gls-pass' $(GLS_WORK)/gls.log
