# ============================================================================
# unit.mk : flop enable activity of the generic netlist
# ============================================================================

# A measurement outside CI, so it stays out of TEST_TARGETS
ACTIVITY_DIR   := $(MVP_ROOT)/dv/activity
ACTIVITY_WORK   = $(BUILD)/activity
ACTIVITY_NET    = $(ACTIVITY_WORK)/mvp_pcu_net.v
ACTIVITY_SRCS   = $(filter-out $(TOP_DIR)/tests_%,$(TOP_SRCS)) $(ACTIVITY_DIR)/test_activity.cpp
ACTIVITY_VFLAGS = --cc --exe --build $(VERILATOR_BUILD) --x-assign unique --x-initial unique \
                  +define+SIMLIB_VERILATOR_COMPAT \
                  -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN -Wno-UNOPTFLAT \
                  -CFLAGS "-std=c++17 -I$(TOP_DIR) -I$(MVP_ROOT)/sw $(TOP_DEFS_default)" \
                  --top-module mvp_pcu

.PHONY: activity

activity:
	mkdir -p $(ACTIVITY_WORK)
	cd $(ACTIVITY_WORK) && MVP_ROOT=$(MVP_ROOT) ACTIVITY_NETLIST=$(ACTIVITY_NET) \
	  yosys -q -l netlist.log -c $(ACTIVITY_DIR)/netlist.tcl
	$(VERILATOR) $(ACTIVITY_VFLAGS) --Mdir $(ACTIVITY_WORK)/obj -o Vmvp_pcu \
	  $(ACTIVITY_DIR)/flop_models.sv $(ACTIVITY_NET) -v $$(yosys-config --datdir)/simlib.v \
	  $(ACTIVITY_SRCS)
	$(ACTIVITY_WORK)/obj/Vmvp_pcu $(SIM_PLUSARGS) +verilator+seed+$(TOP_SEED) \
	  +test=activity_steady > $(ACTIVITY_WORK)/activity.log; \
	  status=$$?; cat $(ACTIVITY_WORK)/activity.log; exit $$status
	@grep -q '^activity-result: ' $(ACTIVITY_WORK)/activity.log \
	  || { echo "activity: no result in $(ACTIVITY_WORK)/activity.log"; exit 1; }
	@netlist=$$(sed -n 's/^activity-netlist: \([0-9]*\) flop cells, \([0-9]*\) flop bits.*/\1 \2/p' \
	    $(ACTIVITY_WORK)/netlist.log); \
	  counted=$$(sed -n 's/^activity: \([0-9]*\) flop cells, \([0-9]*\) flop bits$$/\1 \2/p' \
	    $(ACTIVITY_WORK)/activity.log); \
	  test -n "$$netlist" && test "$$netlist" = "$$counted" \
	  || { echo "activity: netlist has $$netlist flop cells and bits, simulation counted $$counted"; exit 1; }
