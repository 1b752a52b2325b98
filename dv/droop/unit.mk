# ============================================================================
# unit.mk : droop path unit test in both builds
# ============================================================================

DROOP_BUILD := $(BUILD)/droop
DROOP_SRCS  := $(MVP_ROOT)/rtl/mvp_pkg.sv \
               $(MVP_ROOT)/rtl/mvp_clock_gate.sv \
               $(MVP_ROOT)/rtl/mvp_sensor_fe.sv \
               $(MVP_ROOT)/rtl/mvp_droop_det.sv \
               $(MVP_ROOT)/rtl/mvp_throttle_arb.sv \
               $(MVP_ROOT)/dv/droop/tb_droop.sv

# The saturation test forces the arbiter's counters from the testbench
DROOP_FLAGS := -Wno-MULTIDRIVEN

TEST_TARGETS += test-droop

.PHONY: test-droop $(addprefix test-droop-,$(BUILDS))

test-droop: $(addprefix test-droop-,$(BUILDS))

define DROOP_TEST_RULE
test-droop-$(1):
	mkdir -p $(DROOP_BUILD)/$(1)
	$(VERILATOR) $(VERILATOR_FLAGS) $(DROOP_FLAGS) $(PARAMS_$(1)) --top-module tb_droop \
	  -I$(MVP_ROOT)/rtl --Mdir $(DROOP_BUILD)/$(1) $(DROOP_SRCS)
	$(DROOP_BUILD)/$(1)/Vtb_droop $(SIM_PLUSARGS)
endef

$(foreach build,$(BUILDS),$(eval $(call DROOP_TEST_RULE,$(build))))
