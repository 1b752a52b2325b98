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

# Line and branch points, and the cover points of the RTL and the testbench
COV_VFLAGS := --coverage-line --coverage-user

.PHONY: coverage $(addprefix coverage-top-,$(COV_BUILDS)) $(addprefix coverage-merge-,$(COV_BUILDS))

# ----------------------------------------------------------------------------
# Build and run each top-level build
# ----------------------------------------------------------------------------
# The run folder is emptied first, and every test that ran must have left its
# data file, so a crash or a lost file cannot pass as low coverage.
define COV_TOP_RULES
coverage-top-$(1):
	mkdir -p $(COV_WORK)/top-$(1)/obj
	$(VERILATOR) $(TOP_VFLAGS) $(COV_VFLAGS) $(TOP_PARAMS_$(1)) -CFLAGS "$(TOP_DEFS_$(1))" \
	  --Mdir $(COV_WORK)/top-$(1)/obj -o Vmvp_pcu $(TOP_CONFIG) $(TOP_COVER) $(TOP_SRCS)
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
# verilator_coverage merges the tests of each build, writes an info file of
# its line points and one of its branch points, and annotates the sources with
# its cover points. The two builds name their modules apart, so the script
# merges the builds, applies the exclusions and checks the figures.
define COV_MERGE_RULES
coverage-merge-$(1): coverage-top-$(1)
	$(VERILATOR_COVERAGE) --write $(COV_WORK)/top-$(1)/merged.dat $(COV_WORK)/top-$(1)/data/coverage-*.dat
	$(VERILATOR_COVERAGE) --filter-type line --write-info $(COV_WORK)/top-$(1)/lines.info \
	  $(COV_WORK)/top-$(1)/merged.dat
	$(VERILATOR_COVERAGE) --filter-type branch --write-info $(COV_WORK)/top-$(1)/branches.info \
	  $(COV_WORK)/top-$(1)/merged.dat
	rm -rf $(COV_WORK)/top-$(1)/annotated
	$(VERILATOR_COVERAGE) --filter-type user --annotate $(COV_WORK)/top-$(1)/annotated --annotate-all \
	  --annotate-points $(COV_WORK)/top-$(1)/merged.dat > $(COV_WORK)/top-$(1)/annotate.log
endef
$(foreach build,$(COV_BUILDS),$(eval $(call COV_MERGE_RULES,$(build))))

coverage: $(addprefix coverage-merge-,$(COV_BUILDS))
	python3 $(COV_DIR)/report.py --rtl-list $(RTL_F) --exclusions $(COV_EXCLUSIONS) \
	  --target $(COV_TARGET) $(addprefix $(COV_WORK)/top-,$(COV_BUILDS))
