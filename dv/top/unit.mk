# ============================================================================
# unit.mk : top-level C++ harness tests in four builds
# ============================================================================

TOP_DIR    := $(MVP_ROOT)/dv/top
TOP_SRCS   := $(addprefix $(TOP_DIR)/,tb_main.cpp harness.cpp plants.cpp ref_model.cpp snap_model.cpp \
                tests_regs.cpp tests_droop.cpp tests_dvfs.cpp tests_telemetry.cpp func_eval_model.cpp ref_interval.cpp tests_power.cpp ref_control.cpp tests_control.cpp \
                tests_counters.cpp throttle_check.cpp tests_rail.cpp tests_rail_power.cpp)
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
TOP_PARAMS_default := -GNUM_CORES=16 -GCURRENT_LIMIT_EN=1 -GRESIDENCY_EN=1 -GCORE_RAIL_EN=1
TOP_DEFS_default   := -DMVP_NUM_CORES=16 -DMVP_CURRENT_LIMIT_EN=1 -DMVP_RESIDENCY_EN=1 -DMVP_CORE_RAIL_EN=1
TOP_PARAMS_minimal := -GNUM_CORES=4 -GCURRENT_LIMIT_EN=0 -GRESIDENCY_EN=0 -GCORE_RAIL_EN=0
TOP_DEFS_minimal   := -DMVP_NUM_CORES=4 -DMVP_CURRENT_LIMIT_EN=0 -DMVP_RESIDENCY_EN=0 -DMVP_CORE_RAIL_EN=0

# The smallest core count with the current limit on one shared rail, and an
# odd one with the residency counters and per-core rails
TOP_PARAMS_two     := -GNUM_CORES=2 -GCURRENT_LIMIT_EN=1 -GRESIDENCY_EN=0 -GCORE_RAIL_EN=0
TOP_DEFS_two       := -DMVP_NUM_CORES=2 -DMVP_CURRENT_LIMIT_EN=1 -DMVP_RESIDENCY_EN=0 -DMVP_CORE_RAIL_EN=0
TOP_PARAMS_odd     := -GNUM_CORES=7 -GCURRENT_LIMIT_EN=0 -GRESIDENCY_EN=1 -GCORE_RAIL_EN=1
TOP_DEFS_odd       := -DMVP_NUM_CORES=7 -DMVP_CURRENT_LIMIT_EN=0 -DMVP_RESIDENCY_EN=1 -DMVP_CORE_RAIL_EN=1
TOP_BUILDS         := default minimal two odd

# ----------------------------------------------------------------------------
# Shards
# ----------------------------------------------------------------------------
# The whole list runs as TOP_SHARDS processes of one build, each its own make
# target, so that make -j spreads them. A named list runs as one process.
TOP_SHARDS   ?= 8
TOP_SHARD_N  := $(if $(filter all,$(TOP_TESTS)),$(TOP_SHARDS),1)
TOP_SHARD_ID := $(shell seq 0 $$(($(TOP_SHARD_N) - 1)))

# Runs in folder $(1) with the binary $(2) and shard $(3), into the log $(4),
# and leaves the exit status in status
top_shard_run = cd $(1) && $(2) $(SIM_PLUSARGS) +verilator+seed+$(TOP_SEED) +test=$(TOP_TESTS) \
  +shard=$(3)/$(TOP_SHARD_N) > $(4) 2>&1; status=$$?

# Checks the SUMMARY lines of the logs $(2) of target $(1): one per shard, and
# with the whole list, as many tests run as the binary $(3) lists
top_shard_check = logs="$(2)"; \
  summaries=$$(cat $$logs | grep -c '^SUMMARY '); \
  run=$$(sed -n 's/^SUMMARY \([0-9]*\) tests run.*/\1/p' $$logs | awk '{sum += $$1} END {print sum + 0}'); \
  test "$$summaries" = $(TOP_SHARD_N) && test "$$run" -gt 0 \
  || { echo "$(1): $$summaries of $(TOP_SHARD_N) shards summarised, $$run tests run"; exit 1; }; \
  if test "$(TOP_TESTS)" = all; then \
    listed=$$($(3) +list | grep -c .); \
    test "$$run" = "$$listed" || { echo "$(1): $$run tests run of $$listed listed"; exit 1; }; \
  fi; \
  echo "$(1): $$run tests run in $(if $(filter 1,$(TOP_SHARD_N)),one process,$(TOP_SHARD_N) shards)"

# Run-wide totals of the harness, which each shard prints for its own tests,
# summed over the logs $(1)
top_shard_totals = awk ' \
  /^fv invariant held over / {cycles += $$5; guard += $$NF; runs++} \
  /^fv invariant violated in / {violated += $$5; cycles += $$7; runs++} \
  /^headroom invariant held over / {room += $$5; room_runs++} \
  /^headroom invariant violated in / {room_violated += $$5; room += $$7; port += $$NF; room_runs++} \
  /^throttle checker over all tests: / {stretch += $$8; exact += $$13; bounded += $$17; predicted += $$22; \
    capping += $$24; changes += $$27; trips += $$36} \
  /^throttle checker over all tests: .* latency min / {low = (low == "" || $$41 < low) ? $$41 : low; \
    high = ($$43 > high) ? $$43 : high} \
  END { \
    if (runs) printf "fv invariant over all shards: %d core-cycles, %d violated, guard band over %d\n", \
      cycles, violated, guard; \
    if (room_runs) printf "headroom invariant over all shards: %d core-cycles, %d violated, port view %d " \
      "violated\n", room, room_violated, port; \
    if (stretch) printf "throttle checker over all shards: stretch_o in %d core-cycles, throttle_o exact " \
      "in %d and bounded in %d, cap level predicted in %d of %d capping runs, %d cap level changes compared " \
      "in their exact cycle, %d droop trips, latency min %s max %s\n", stretch, exact, bounded, predicted, \
      capping, changes, trips, low, high; \
  }' $(1)

# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------
TEST_TARGETS += $(addprefix test-top-,$(TOP_BUILDS))

.PHONY: $(addprefix test-top-,$(TOP_BUILDS)) $(addprefix top-build-,$(TOP_BUILDS))

# Verilator rebuilds only what changed, so the build runs on every call. It
# reads the sources by paths relative to MVP_ROOT, so the model of a mutant
# copy differs from that of the main build only in the files that the mutated
# line reaches, and the other files hit the object cache.
define TOP_BUILD_RULES
top-build-$(1):
	mkdir -p $(BUILD)/top-$(1)
	cd $(MVP_ROOT) && MVP_ROOT=. $(VERILATOR) $(TOP_VFLAGS) $(TOP_PARAMS_$(1)) -CFLAGS "$(TOP_DEFS_$(1))" \
	  --Mdir $(BUILD)/top-$(1) -o Vmvp_pcu \
	  $(patsubst $(MVP_ROOT)/%,%,$(TOP_CONFIG) $(TOP_COVER) $(TOP_SRCS))

TOP_SHARDS_$(1) := $$(addprefix test-top-$(1)-shard-,$$(TOP_SHARD_ID))
.PHONY: $$(TOP_SHARDS_$(1))

$$(TOP_SHARDS_$(1)): test-top-$(1)-shard-%: top-build-$(1)
	$$(call top_shard_run,$(BUILD)/top-$(1),./Vmvp_pcu,$$*,shard-$$*.log); \
	  cat shard-$$*.log; exit $$$$status

test-top-$(1): $$(TOP_SHARDS_$(1))
	@$$(call top_shard_totals,$$(patsubst %,$(BUILD)/top-$(1)/shard-%.log,$$(TOP_SHARD_ID)))
	@$$(call top_shard_check,test-top-$(1),$$(patsubst %,$(BUILD)/top-$(1)/shard-%.log,$$(TOP_SHARD_ID)),$(BUILD)/top-$(1)/Vmvp_pcu)
endef
$(foreach build,$(TOP_BUILDS),$(eval $(call TOP_BUILD_RULES,$(build))))
