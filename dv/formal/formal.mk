# ============================================================================
# formal.mk : SymbiYosys proofs and their assertions in simulation
# ============================================================================

FORMAL_BUILD   := $(BUILD)/formal
FORMAL_DIR     := $(MVP_ROOT)/dv/formal
SBY            ?= sby
# Seconds per run; a run cut off by the limit fails
FORMAL_TIMEOUT ?= 1200

# Proof runs as sby file and task. The two top-level invariants and the two
# sequencer covers have a target of their own, because each takes longer than
# CI allows. The sequencer proofs are the longest runs, so they are listed
# first and start first under make -j.
FORMAL_RUNS       := dvfs_seq.prove \
                     dvfs_rails.prove \
                     dvfs_rails.cover \
                     droop_top.stretch \
                     droop_top.throttle \
                     droop_path.default \
                     droop_path.minimal \
                     vf_rising.lemma
FORMAL_EXTRA_RUNS := dvfs_top_rails.prove \
                     dvfs_seq.cover_fixed \
                     dvfs_seq.cover_free \
                     dvfs_top.prove

.PHONY: formal formal-extra test-formal-sva

formal: $(addprefix formal-,$(FORMAL_RUNS))

formal-extra: $(addprefix formal-,$(FORMAL_EXTRA_RUNS))

# Each top-level invariant alone takes about fifteen minutes
$(addprefix formal-,$(FORMAL_EXTRA_RUNS)): FORMAL_TIMEOUT := 1800

# Proof and task of a formal-PROOF.TASK target
formal_proof = $(basename $*)
formal_task  = $(subst .,,$(suffix $*))

# Each run has its own source list, sby file and work folder, so a run waits
# for no other target and make can start the sequencer proof at once. The
# proofs read the clock-gate cell model in place of rtl/mvp_clock_gate.sv. A
# run passes only when sby exits cleanly and its status reads PASS, so a
# failure, an UNKNOWN, a time-out or a missing tool fails the target.
formal-%:
	mkdir -p $(FORMAL_BUILD)
	{ grep -v -e '^//' -e '/mvp_clock_gate\.sv$$' $(RTL_F); \
	  echo '$${MVP_ROOT}/dv/formal/mvp_fv_clock_gate.sv'; } \
	  | sed 's#$${MVP_ROOT}#$(MVP_ROOT)#g' > $(FORMAL_BUILD)/$*.f
	sed -e 's#@MVP_ROOT@#$(MVP_ROOT)#g' -e 's#@FORMAL_F@#$(FORMAL_BUILD)/$*.f#g' \
	  $(FORMAL_DIR)/$(formal_proof).sby > $(FORMAL_BUILD)/$*.sby
	cd $(FORMAL_BUILD) && \
	  timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $* $*.sby $(formal_task) > $*.log 2>&1; \
	  status=$$?; grep -E 'summary|DONE' $(FORMAL_BUILD)/$*.log; \
	  test $$status -eq 0 && grep -q '^PASS' $(FORMAL_BUILD)/$*/status \
	  || { echo "formal-$*: not proved, see $(FORMAL_BUILD)/$*.log"; exit 1; }

# ----------------------------------------------------------------------------
# The same assertions in Verilator, on random traffic within the assumptions
# ----------------------------------------------------------------------------
FORMAL_SVA_SRCS := $(FORMAL_DIR)/mvp_fv_pkg.sv \
                   $(FORMAL_DIR)/mvp_fv_plants.sv \
                   $(FORMAL_DIR)/mvp_fv_apb_rules.sv \
                   $(FORMAL_DIR)/mvp_fv_dvfs_links.sv \
                   $(FORMAL_DIR)/mvp_fv_droop_top.sv \
                   $(FORMAL_DIR)/mvp_fv_droop_path.sv \
                   $(FORMAL_DIR)/mvp_fv_dvfs_top.sv \
                   $(FORMAL_DIR)/mvp_fv_dvfs_seq.sv \
                   $(FORMAL_DIR)/mvp_fv_rising.sv \
                   $(FORMAL_DIR)/tb_formal.sv

TEST_TARGETS += test-formal-sva

test-formal-sva:
	mkdir -p $(FORMAL_BUILD)/sva
	$(VERILATOR) $(VERILATOR_FLAGS) --top-module tb_formal -I$(MVP_ROOT)/rtl \
	  --Mdir $(FORMAL_BUILD)/sva -f $(RTL_F) $(FORMAL_SVA_SRCS)
	$(FORMAL_BUILD)/sva/Vtb_formal $(SIM_PLUSARGS)

# The per-core rail wrapper in Verilator
FORMAL_RAILS_SRCS := $(FORMAL_DIR)/mvp_fv_pkg.sv \
                     $(FORMAL_DIR)/mvp_fv_plants.sv \
                     $(FORMAL_DIR)/mvp_fv_vreg_plants.sv \
                     $(FORMAL_DIR)/mvp_fv_vreg_lemmas.sv \
                     $(FORMAL_DIR)/mvp_fv_dvfs_rails.sv \
                     $(FORMAL_DIR)/tb_formal_rails.sv

TEST_TARGETS += test-formal-sva-rails

.PHONY: test-formal-sva-rails

test-formal-sva-rails:
	mkdir -p $(FORMAL_BUILD)/sva_rails
	$(VERILATOR) $(VERILATOR_FLAGS) --top-module tb_formal_rails -I$(MVP_ROOT)/rtl \
	  --Mdir $(FORMAL_BUILD)/sva_rails -f $(RTL_F) $(FORMAL_RAILS_SRCS)
	$(FORMAL_BUILD)/sva_rails/Vtb_formal_rails $(SIM_PLUSARGS)
