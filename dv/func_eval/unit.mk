# ============================================================================
# unit.mk : function evaluator exhaustive test
# ============================================================================

FUNC_EVAL_BUILD := $(BUILD)/func_eval
FUNC_EVAL_SRCS  := $(MVP_ROOT)/rtl/mvp_pkg.sv \
                   $(MVP_ROOT)/rtl/mvp_func_eval_table.sv \
                   $(MVP_ROOT)/rtl/mvp_clock_gate.sv \
                   $(MVP_ROOT)/rtl/mvp_func_eval.sv \
                   $(MVP_ROOT)/dv/func_eval/tb_func_eval.sv

TEST_TARGETS += test-func-eval

.PHONY: test-func-eval

test-func-eval:
	mkdir -p $(FUNC_EVAL_BUILD)
	$(VERILATOR) $(VERILATOR_FLAGS) --top-module tb_func_eval \
	  -I$(MVP_ROOT)/rtl --Mdir $(FUNC_EVAL_BUILD) $(FUNC_EVAL_SRCS)
	$(FUNC_EVAL_BUILD)/Vtb_func_eval $(SIM_PLUSARGS)
