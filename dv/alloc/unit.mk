# ============================================================================
# unit.mk : budget allocator testbench and sequencer proof
# ============================================================================

ALLOC_DIR     := $(MVP_ROOT)/dv/alloc
ALLOC_TOP_DIR := $(MVP_ROOT)/dv/top
ALLOC_CORES   := 2 4 16
ALLOC_SEEDS   ?= 1 2
ALLOC_RUNS    ?= 600

# The allocator, the evaluator and their packages, in source-list order
ALLOC_RTL := $(shell sed -n -e 's|$${MVP_ROOT}|$(MVP_ROOT)|' \
               -e '/mvp_\(pkg\|func_eval\|alloc_\|budget_alloc\)/p' $(RTL_F))
ALLOC_SRCS := $(ALLOC_RTL) $(ALLOC_DIR)/tb_alloc_top.sv $(ALLOC_DIR)/tb_alloc.cpp \
              $(ALLOC_TOP_DIR)/ref_control.cpp $(ALLOC_TOP_DIR)/func_eval_model.cpp

# With per-core rails the bench checks against its own model of the
# interface datasheet's allocation in current
ALLOC_RAIL_SRCS := $(ALLOC_RTL) $(ALLOC_DIR)/tb_alloc_top.sv $(ALLOC_DIR)/tb_alloc_rail.cpp \
                   $(ALLOC_DIR)/ref_alloc_rail.cpp $(ALLOC_TOP_DIR)/func_eval_model.cpp

ALLOC_VFLAGS := --cc --exe --build --assert --x-assign unique --x-initial unique \
                -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL $(VERILATOR_BUILD) \
                -I$(MVP_ROOT)/rtl --top-module tb_alloc_top \
                -CFLAGS "-std=c++17 -I$(ALLOC_TOP_DIR) -I$(ALLOC_DIR)"

TEST_TARGETS += test-alloc

.PHONY: test-alloc $(addprefix test-alloc-,$(ALLOC_CORES)) \
        $(addprefix test-alloc-rail-,$(ALLOC_CORES))

test-alloc: $(addprefix test-alloc-,$(ALLOC_CORES)) $(addprefix test-alloc-rail-,$(ALLOC_CORES))

# Every seed runs even after a failing one
define ALLOC_RULES
test-alloc-$(1):
	mkdir -p $(BUILD)/alloc-$(1)
	$(VERILATOR) $(ALLOC_VFLAGS) -GNUM_CORES=$(1) -GCORE_RAIL_EN=0 -CFLAGS "-DMVP_NUM_CORES=$(1)" \
	  --Mdir $(BUILD)/alloc-$(1) -o Vtb_alloc_top $(ALLOC_SRCS)
	status=0; for seed in $(ALLOC_SEEDS); do \
	  $(BUILD)/alloc-$(1)/Vtb_alloc_top $(SIM_PLUSARGS) +verilator+seed+$$$$seed +seed=$$$$seed \
	    +runs=$(ALLOC_RUNS) || status=1; \
	done; exit $$$$status

test-alloc-rail-$(1):
	mkdir -p $(BUILD)/alloc-rail-$(1)
	$(VERILATOR) $(ALLOC_VFLAGS) -GNUM_CORES=$(1) -GCORE_RAIL_EN=1 -CFLAGS "-DMVP_NUM_CORES=$(1)" \
	  --Mdir $(BUILD)/alloc-rail-$(1) -o Vtb_alloc_top $(ALLOC_RAIL_SRCS)
	status=0; for seed in $(ALLOC_SEEDS); do \
	  $(BUILD)/alloc-rail-$(1)/Vtb_alloc_top $(SIM_PLUSARGS) +verilator+seed+$$$$seed \
	    +seed=$$$$seed +runs=$(ALLOC_RUNS) || status=1; \
	done; exit $$$$status
endef
$(foreach cores,$(ALLOC_CORES),$(eval $(call ALLOC_RULES,$(cores))))

# ----------------------------------------------------------------------------
# Sequencer timing invariants at two cores, proved with SymbiYosys in both
# rail structures
# ----------------------------------------------------------------------------
# Each task passes only when sby exits cleanly and its status reads PASS
ALLOC_FORMAL_BUILD   := $(BUILD)/formal-alloc
ALLOC_FORMAL_TARGETS := formal-alloc-prove formal-alloc-cover formal-alloc-prove_rail

.PHONY: formal-alloc $(ALLOC_FORMAL_TARGETS)

formal-alloc: $(ALLOC_FORMAL_TARGETS)

# The removed sequencer waits rest on these invariants, so CI proves them
formal: formal-alloc

$(ALLOC_FORMAL_TARGETS): formal-alloc-%:
	mkdir -p $(ALLOC_FORMAL_BUILD)
	sed -e 's#@MVP_ROOT@#$(MVP_ROOT)#g' $(ALLOC_DIR)/alloc_seq.sby > $(ALLOC_FORMAL_BUILD)/$*.sby
	cd $(ALLOC_FORMAL_BUILD) && \
	  timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $* $*.sby $* > $*.log 2>&1; \
	  status=$$?; grep -E 'summary|DONE' $(ALLOC_FORMAL_BUILD)/$*.log; \
	  test $$status -eq 0 && grep -q '^PASS' $(ALLOC_FORMAL_BUILD)/$*/status \
	  || { echo "$@: not proved, see $(ALLOC_FORMAL_BUILD)/$*.log"; exit 1; }

# ----------------------------------------------------------------------------
# Setup waits of the sequencer with per-core rails, at two cores
# ----------------------------------------------------------------------------
# The proof passes when its status reads PASS. The reach tasks expect their
# decision point, stated as never reached, to fail. The cover search expects
# both waits unreached, and its log must say so for each.
ALLOC_WAITS_TARGETS := formal-alloc-waits-prove formal-alloc-waits-reach_weights \
                       formal-alloc-waits-reach_freed formal-alloc-waits-cover

.PHONY: formal-alloc-waits $(ALLOC_WAITS_TARGETS)

formal-alloc-waits: $(ALLOC_WAITS_TARGETS)

formal: formal-alloc-waits-prove formal-alloc-waits-reach_weights formal-alloc-waits-reach_freed

formal-alloc-waits-prove: ALLOC_WAITS_STATUS := PASS
$(filter-out %-prove,$(ALLOC_WAITS_TARGETS)): ALLOC_WAITS_STATUS := FAIL

# The cover search's SMT steps past cycle 185 take a minute or more each
formal-alloc-waits-cover: FORMAL_TIMEOUT := 3600

$(ALLOC_WAITS_TARGETS): formal-alloc-waits-%:
	mkdir -p $(ALLOC_FORMAL_BUILD)
	sed -e 's#@MVP_ROOT@#$(MVP_ROOT)#g' $(ALLOC_DIR)/alloc_waits.sby > $(ALLOC_FORMAL_BUILD)/waits_$*.sby
	cd $(ALLOC_FORMAL_BUILD) && \
	  timeout $(FORMAL_TIMEOUT) $(SBY) -f -d waits_$* waits_$*.sby $* > waits_$*.log 2>&1; \
	  status=$$?; grep -E 'summary|DONE' $(ALLOC_FORMAL_BUILD)/waits_$*.log; \
	  test $$status -eq 0 && grep -q '^$(ALLOC_WAITS_STATUS) ' $(ALLOC_FORMAL_BUILD)/waits_$*/status \
	  && { test $* != cover || test $$(grep -c 'Unreached cover statement at' waits_$*.log) -eq 2; } \
	  || { echo "$@: not $(ALLOC_WAITS_STATUS) as expected, see $(ALLOC_FORMAL_BUILD)/waits_$*.log"; exit 1; }
