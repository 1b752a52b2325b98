# ============================================================================
# unit.mk : mvp_regfile unit testbench
# ============================================================================

REGFILE_BUILD := $(BUILD)/regfile
REGFILE_SRCS  := $(MVP_ROOT)/rtl/mvp_pkg.sv \
                 $(MVP_ROOT)/rtl/mvp_clock_gate.sv \
                 $(MVP_ROOT)/rtl/mvp_gated_reg.sv \
                 $(MVP_ROOT)/rtl/mvp_regfile_pkg.sv \
                 $(MVP_ROOT)/rtl/mvp_regfile_core.sv \
                 $(MVP_ROOT)/rtl/mvp_regfile_groups.sv \
                 $(MVP_ROOT)/rtl/mvp_regfile_config.sv \
                 $(MVP_ROOT)/rtl/mvp_regfile_status.sv \
                 $(MVP_ROOT)/rtl/mvp_regfile.sv \
                 $(MVP_ROOT)/dv/regfile/tb_regfile_model.sv \
                 $(MVP_ROOT)/dv/regfile/tb_regfile.sv

# Runs named NUM_CORES_CURRENT_LIMIT_EN_RESIDENCY_EN_CORE_RAIL_EN
REGFILE_CONFIGS := 16_1_1_1 16_0_0_0 3_1_0_0 3_0_1_1 7_0_1_1 2_1_0_1
REGFILE_RUNS    := $(addprefix test-regfile-,$(REGFILE_CONFIGS))
REGFILE_CONES   := $(addprefix test-regfile-cone-,$(REGFILE_CONFIGS))

regfile_param = $(word $(1),$(subst _, ,$(2)))
regfile_params = -GNUM_CORES=$(call regfile_param,1,$(1)) \
                 -GCURRENT_LIMIT_EN=$(call regfile_param,2,$(1)) \
                 -GRESIDENCY_EN=$(call regfile_param,3,$(1)) \
                 -GCORE_RAIL_EN=$(call regfile_param,4,$(1))

.PHONY: test-regfile test-regfile-16_1_1 $(REGFILE_RUNS) $(REGFILE_CONES)
TEST_TARGETS += test-regfile

test-regfile: $(REGFILE_RUNS) $(REGFILE_CONES)

# Name of the default run before CORE_RAIL_EN, kept for the mutant table
test-regfile-16_1_1: test-regfile-16_1_1_1

$(REGFILE_RUNS): test-regfile-%: $(REGFILE_SRCS)
	mkdir -p $(REGFILE_BUILD)/$*
	$(VERILATOR) $(VERILATOR_FLAGS) -I$(MVP_ROOT)/rtl --top-module tb_regfile \
	  $(call regfile_params,$*) \
	  --Mdir $(REGFILE_BUILD)/$* -o Vtb_regfile $(REGFILE_SRCS) > $(REGFILE_BUILD)/$*/build.log 2>&1 \
	  || (cat $(REGFILE_BUILD)/$*/build.log; exit 1)
	$(REGFILE_BUILD)/$*/Vtb_regfile $(SIM_PLUSARGS) > $(REGFILE_BUILD)/$*/run.log 2>&1; \
	  status=$$?; tail -n 3 $(REGFILE_BUILD)/$*/run.log; \
	  test $$status -eq 0 && grep -q "tb_regfile: PASSED" $(REGFILE_BUILD)/$*/run.log

# No input port may reach an output of the register file without a register
$(REGFILE_CONES): test-regfile-cone-%: $(REGFILE_SRCS) $(MVP_ROOT)/dv/regfile/port_cone.tcl
	mkdir -p $(REGFILE_BUILD)/$*
	cd $(REGFILE_BUILD)/$* && CONE_PARAMS="$(call regfile_params,$*)" \
	  yosys -q -l cone.log -c $(MVP_ROOT)/dv/regfile/port_cone.tcl > /dev/null \
	  || { grep -E 'port-cone|ERROR' cone.log; exit 1; }
	@grep -q '^port-cone: pass' $(REGFILE_BUILD)/$*/cone.log
