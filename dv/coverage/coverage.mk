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
# The tests run in the shards of the top-level tests. The data folder is
# emptied after the build, and every test that ran in any shard must have left
# its data file, so a crash or a lost file cannot pass as low coverage.
define COV_TOP_RULES
coverage-build-$(1):
	mkdir -p $(COV_WORK)/top-$(1)/obj
	$(VERILATOR) $(TOP_VFLAGS) $(COV_VFLAGS) $(TOP_PARAMS_$(1)) -CFLAGS "$(TOP_DEFS_$(1))" \
	  --Mdir $(COV_WORK)/top-$(1)/obj -o Vmvp_pcu $(TOP_CONFIG) $(TOP_COVER) $(TOP_SRCS)
	rm -rf $(COV_WORK)/top-$(1)/data $(COV_WORK)/top-$(1)/run-*.log
	mkdir -p $(COV_WORK)/top-$(1)/data

COV_SHARDS_$(1) := $$(addprefix coverage-top-$(1)-shard-,$$(TOP_SHARD_ID))
.PHONY: coverage-build-$(1) $$(COV_SHARDS_$(1))

$$(COV_SHARDS_$(1)): coverage-top-$(1)-shard-%: coverage-build-$(1)
	$$(call top_shard_run,$(COV_WORK)/top-$(1)/data,../obj/Vmvp_pcu,$$*,../run-$$*.log); \
	  grep -E '^(SUMMARY|  FAILED)' ../run-$$*.log; \
	  test $$$$status -eq 0 || { echo "coverage-top-$(1): shard $$* failed with status $$$$status"; exit 1; }

coverage-top-$(1): $$(COV_SHARDS_$(1))
	@$$(call top_shard_check,coverage-top-$(1),$$(patsubst %,$(COV_WORK)/top-$(1)/run-%.log,$$(TOP_SHARD_ID)),$(COV_WORK)/top-$(1)/obj/Vmvp_pcu)
	@run=$$$$(sed -n 's/^SUMMARY \([0-9]*\) tests run.*/\1/p' $(COV_WORK)/top-$(1)/run-*.log | awk '{sum += $$$$1} END {print sum + 0}'); \
	  files=$$$$(ls $(COV_WORK)/top-$(1)/data | grep -c '^coverage-.*\.dat$$$$'); \
	  test "$$$$run" -gt 0 && test "$$$$files" = "$$$$run" \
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
