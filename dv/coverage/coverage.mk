# ============================================================================
# coverage.mk : line and branch coverage of the top-level tests
# ============================================================================

ifndef TOP_VFLAGS
$(error coverage.mk needs the top-level test fragment dv/top/unit.mk)
endif

COV_DIR            := $(MVP_ROOT)/dv/coverage
COV_WORK            = $(BUILD)/coverage
COV_BUILDS         := default minimal
COV_EXCLUSIONS     := $(COV_DIR)/exclusions.tsv
COV_TARGET         ?= 90
VERILATOR_COVERAGE ?= verilator_coverage

# Branch points (if and else arms, case items) are part of line coverage
COV_VFLAGS := --coverage-line --coverage-user

.PHONY: coverage $(addprefix coverage-top-,$(COV_BUILDS))

# ----------------------------------------------------------------------------
# Build and run each top-level build
# ----------------------------------------------------------------------------
# The run folder is emptied first, and every test that ran must have left its
# data file, so a crash or a lost file cannot pass as low coverage.
define COV_TOP_RULES
coverage-top-$(1):
	mkdir -p $(COV_WORK)/top-$(1)/obj
	$(VERILATOR) $(TOP_VFLAGS) $(COV_VFLAGS) $(TOP_PARAMS_$(1)) -CFLAGS "$(TOP_DEFS_$(1))" \
	  --Mdir $(COV_WORK)/top-$(1)/obj -o Vmvp_pcu $(TOP_SRCS)
	rm -rf $(COV_WORK)/top-$(1)/data
	mkdir -p $(COV_WORK)/top-$(1)/data
	cd $(COV_WORK)/top-$(1)/data && ../obj/Vmvp_pcu $(SIM_PLUSARGS) \
	  +verilator+seed+$(TOP_SEED) +test=$(TOP_TESTS) > ../run.log 2>&1; \
	  status=$$$$?; grep -E '^(SUMMARY|  FAILED)' ../run.log; \
	  test $$$$status -eq 0 || { echo "coverage-top-$(1): run failed with status $$$$status"; exit 1; }
	@run=$$$$(sed -n 's/^SUMMARY \([0-9]*\) tests run.*/\1/p' $(COV_WORK)/top-$(1)/run.log); \
	  files=$$$$(ls $(COV_WORK)/top-$(1)/data | grep -c '^coverage-.*\.dat$$$$'); \
	  test -n "$$$$run" && test "$$$$run" -gt 0 && test "$$$$files" = "$$$$run" \
	  || { echo "coverage-top-$(1): $$$$run tests run, $$$$files data files"; exit 1; }
endef
$(foreach build,$(COV_BUILDS),$(eval $(call COV_TOP_RULES,$(build))))

# ----------------------------------------------------------------------------
# Merge, annotate and report
# ----------------------------------------------------------------------------
coverage: $(addprefix coverage-top-,$(COV_BUILDS))
	$(VERILATOR_COVERAGE) --write $(COV_WORK)/merged.dat \
	  $(foreach build,$(COV_BUILDS),$(COV_WORK)/top-$(build)/data/coverage-*.dat)
	rm -rf $(COV_WORK)/annotated
	$(VERILATOR_COVERAGE) --annotate $(COV_WORK)/annotated --annotate-min 1 \
	  $(COV_WORK)/merged.dat > $(COV_WORK)/annotate.log
	@echo "Per instance, before exclusions:"
	@grep -E '^  (line|branch) ' $(COV_WORK)/annotate.log
	python3 $(COV_DIR)/report.py --rtl-list $(RTL_F) --exclusions $(COV_EXCLUSIONS) \
	  --target $(COV_TARGET) --uncovered $(COV_WORK)/uncovered.txt $(COV_WORK)/merged.dat
