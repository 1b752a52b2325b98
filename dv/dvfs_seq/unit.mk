# ============================================================================
# unit.mk : DVFS sequencer unit test
# ============================================================================

DVFS_SEQ_BUILD := $(BUILD)/dvfs_seq
DVFS_SEQ_CORES := 2 4 16
DVFS_SEQ_SRCS  := $(MVP_ROOT)/rtl/mvp_pkg.sv \
                  $(MVP_ROOT)/rtl/mvp_clock_gate.sv \
                  $(MVP_ROOT)/rtl/mvp_dvfs_table.sv \
                  $(MVP_ROOT)/rtl/mvp_dvfs_targets.sv \
                  $(MVP_ROOT)/rtl/mvp_dvfs_codes.sv \
                  $(MVP_ROOT)/rtl/mvp_dvfs_vreg.sv \
                  $(MVP_ROOT)/rtl/mvp_dvfs_seq.sv \
                  $(MVP_ROOT)/dv/dvfs_seq/tb_dvfs_responder.sv \
                  $(MVP_ROOT)/dv/dvfs_seq/tb_dvfs_seq.sv

TEST_TARGETS += test-dvfs-seq

.PHONY: test-dvfs-seq

# One build per core count, each run to completion before the next
test-dvfs-seq:
	set -e; for cores in $(DVFS_SEQ_CORES); do \
	  mkdir -p $(DVFS_SEQ_BUILD)/n$$cores; \
	  $(VERILATOR) $(VERILATOR_FLAGS) --top-module tb_dvfs_seq -GNUM_CORES=$$cores \
	    -I$(MVP_ROOT)/rtl --Mdir $(DVFS_SEQ_BUILD)/n$$cores $(DVFS_SEQ_SRCS); \
	  $(DVFS_SEQ_BUILD)/n$$cores/Vtb_dvfs_seq $(SIM_PLUSARGS); \
	done
