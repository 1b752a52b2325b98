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

# The droop path has the two options of the throttle arbiter only
DROOP_BUILDS         := default minimal
DROOP_PARAMS_default := -GCURRENT_LIMIT_EN=1 -GRESIDENCY_EN=1
DROOP_PARAMS_minimal := -GCURRENT_LIMIT_EN=0 -GRESIDENCY_EN=0

TEST_TARGETS += test-droop

.PHONY: test-droop $(addprefix test-droop-,$(DROOP_BUILDS))

test-droop: $(addprefix test-droop-,$(DROOP_BUILDS))

define DROOP_TEST_RULE
test-droop-$(1):
	mkdir -p $(DROOP_BUILD)/$(1)
	$(VERILATOR) $(VERILATOR_FLAGS) $(DROOP_FLAGS) $(DROOP_PARAMS_$(1)) --top-module tb_droop \
	  -I$(MVP_ROOT)/rtl --Mdir $(DROOP_BUILD)/$(1) $(DROOP_SRCS)
	$(DROOP_BUILD)/$(1)/Vtb_droop $(SIM_PLUSARGS)
endef

$(foreach build,$(DROOP_BUILDS),$(eval $(call DROOP_TEST_RULE,$(build))))
