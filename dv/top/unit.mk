# ============================================================================
# unit.mk : top-level C++ harness tests, default and minimal builds
# ============================================================================

TOP_DIR    := $(MVP_ROOT)/dv/top
TOP_SRCS   := $(addprefix $(TOP_DIR)/,tb_main.cpp harness.cpp plants.cpp ref_model.cpp snap_model.cpp \
                tests_regs.cpp tests_droop.cpp tests_dvfs.cpp tests_telemetry.cpp func_eval_model.cpp ref_interval.cpp tests_power.cpp ref_control.cpp tests_control.cpp \
                tests_counters.cpp throttle_check.cpp)
TOP_HDRS   := $(addprefix $(TOP_DIR)/,harness.h plants.h ref_model.h snap_model.h func_eval_model.h ref_interval.h ref_control.h \
                throttle_check.h)
TOP_COVER  := $(TOP_DIR)/mvp_pcu_cover.sv
TOP_CONFIG := $(TOP_DIR)/deposit.vlt
TOP_SEED   ?= 1
TOP_TESTS  ?= all

# Verilator in C++ mode: the harness owns main() and the clock
TOP_VFLAGS := --cc --exe --build --assert --x-assign unique --x-initial unique \
              -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL $(VERILATOR_BUILD) \
              -CFLAGS "-std=c++17 -I$(TOP_DIR) -I$(MVP_ROOT)/sw" \
              -f $(RTL_F) --top-module mvp_pcu

# Parameters and the matching harness build configuration
TOP_PARAMS_default := -GNUM_CORES=16 -GCURRENT_LIMIT_EN=1 -GRESIDENCY_EN=1
TOP_DEFS_default   := -DMVP_NUM_CORES=16 -DMVP_CURRENT_LIMIT_EN=1 -DMVP_RESIDENCY_EN=1
TOP_PARAMS_minimal := -GNUM_CORES=4 -GCURRENT_LIMIT_EN=0 -GRESIDENCY_EN=0
TOP_DEFS_minimal   := -DMVP_NUM_CORES=4 -DMVP_CURRENT_LIMIT_EN=0 -DMVP_RESIDENCY_EN=0

TEST_TARGETS += test-top-default test-top-minimal

.PHONY: test-top-default test-top-minimal

# Verilator rebuilds only what changed, so the build runs on every call
define TOP_BUILD_RULES
test-top-$(1):
	mkdir -p $(BUILD)/top-$(1)
	$(VERILATOR) $(TOP_VFLAGS) $(TOP_PARAMS_$(1)) -CFLAGS "$(TOP_DEFS_$(1))" \
	  --Mdir $(BUILD)/top-$(1) -o Vmvp_pcu $(TOP_CONFIG) $(TOP_COVER) $(TOP_SRCS)
	$(BUILD)/top-$(1)/Vmvp_pcu $(SIM_PLUSARGS) +verilator+seed+$(TOP_SEED) +test=$(TOP_TESTS)
endef
$(foreach build,default minimal,$(eval $(call TOP_BUILD_RULES,$(build))))
