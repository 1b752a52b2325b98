# ============================================================================
# unit.mk : DVFS sequencer unit tests
# ============================================================================

DVFS_SEQ_BUILD       := $(BUILD)/dvfs_seq
DVFS_SEQ_CORES       := 2 4 16
DVFS_SEQ_RAIL_CORES  := 2 4 16
DVFS_SEQ_RTL         := $(MVP_ROOT)/rtl/mvp_pkg.sv \
                        $(MVP_ROOT)/rtl/mvp_dvfs_pkg.sv \
                        $(MVP_ROOT)/rtl/mvp_clock_gate.sv \
                        $(MVP_ROOT)/rtl/mvp_timeout_tick.sv \
                        $(MVP_ROOT)/rtl/mvp_dvfs_table.sv \
                        $(MVP_ROOT)/rtl/mvp_dvfs_targets.sv \
                        $(MVP_ROOT)/rtl/mvp_dvfs_codes.sv \
                        $(MVP_ROOT)/rtl/mvp_dvfs_vreg.sv \
                        $(MVP_ROOT)/rtl/mvp_dvfs_ratio.sv \
                        $(MVP_ROOT)/rtl/mvp_dvfs_rail.sv \
                        $(MVP_ROOT)/rtl/mvp_dvfs_boot.sv \
                        $(MVP_ROOT)/rtl/mvp_dvfs_lemmas.sv \
                        $(MVP_ROOT)/rtl/mvp_dvfs_seq.sv \
                        $(MVP_ROOT)/dv/dvfs_seq/tb_dvfs_responder.sv
DVFS_SEQ_SRCS        := $(DVFS_SEQ_RTL) $(MVP_ROOT)/dv/dvfs_seq/tb_dvfs_seq.sv
DVFS_SEQ_RAIL_SRCS   := $(DVFS_SEQ_RTL) $(MVP_ROOT)/dv/dvfs_seq/tb_dvfs_rails.sv

TEST_TARGETS += test-dvfs-seq

.PHONY: test-dvfs-seq test-dvfs-seq-shared test-dvfs-seq-rails

test-dvfs-seq: test-dvfs-seq-shared test-dvfs-seq-rails

# One build per core count, each run to completion before the next. The
# shared-rail bench runs the sequencer with CORE_RAIL_EN = 0.
test-dvfs-seq-shared:
	set -e; for cores in $(DVFS_SEQ_CORES); do \
	  mkdir -p $(DVFS_SEQ_BUILD)/n$$cores; \
	  $(VERILATOR) $(VERILATOR_FLAGS) --top-module tb_dvfs_seq -GNUM_CORES=$$cores \
	    -I$(MVP_ROOT)/rtl --Mdir $(DVFS_SEQ_BUILD)/n$$cores $(DVFS_SEQ_SRCS); \
	  $(DVFS_SEQ_BUILD)/n$$cores/Vtb_dvfs_seq $(SIM_PLUSARGS); \
	done

# Every core count runs even when one fails, and the target fails if any did
test-dvfs-seq-rails:
	status=0; for cores in $(DVFS_SEQ_RAIL_CORES); do \
	  mkdir -p $(DVFS_SEQ_BUILD)/rails_n$$cores; \
	  $(VERILATOR) $(VERILATOR_FLAGS) --top-module tb_dvfs_rails -GNUM_CORES=$$cores \
	    -I$(MVP_ROOT)/rtl --Mdir $(DVFS_SEQ_BUILD)/rails_n$$cores $(DVFS_SEQ_RAIL_SRCS) \
	  && $(DVFS_SEQ_BUILD)/rails_n$$cores/Vtb_dvfs_rails $(SIM_PLUSARGS) || status=1; \
	done; exit $$status
