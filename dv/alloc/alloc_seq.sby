# ============================================================================
# alloc_seq.sby : allocator sequencer timing invariants at two cores
# ============================================================================

[tasks]
prove
cover
prove_rail

[options]
prove: mode prove
prove_rail: mode prove
cover: mode cover
cover: depth 30
cover: vcd off

[engines]
prove: abc pdr
prove_rail: abc pdr
cover: smtbmc bitwuzla

[script]
~prove_rail: read_slang -D FORMAL -G NUM_CORES=2 -G CORE_RAIL_EN=0 --top mvp_fv_alloc_seq -I @MVP_ROOT@/rtl @MVP_ROOT@/rtl/mvp_pkg.sv @MVP_ROOT@/dv/formal/mvp_fv_clock_gate.sv @MVP_ROOT@/rtl/mvp_func_eval_table.sv @MVP_ROOT@/rtl/mvp_func_eval.sv @MVP_ROOT@/rtl/mvp_alloc_pkg.sv @MVP_ROOT@/rtl/mvp_alloc_cost.sv @MVP_ROOT@/rtl/mvp_alloc_share.sv @MVP_ROOT@/rtl/mvp_alloc_leak.sv @MVP_ROOT@/rtl/mvp_alloc_current.sv @MVP_ROOT@/rtl/mvp_alloc_volt.sv @MVP_ROOT@/rtl/mvp_alloc_htable.sv @MVP_ROOT@/rtl/mvp_alloc_cores.sv @MVP_ROOT@/rtl/mvp_alloc_table.sv @MVP_ROOT@/rtl/mvp_alloc_seq.sv @MVP_ROOT@/rtl/mvp_budget_alloc.sv @MVP_ROOT@/dv/alloc/mvp_fv_alloc_seq.sv
prove_rail: read_slang -D FORMAL -G NUM_CORES=2 -G CORE_RAIL_EN=1 --top mvp_fv_alloc_seq -I @MVP_ROOT@/rtl @MVP_ROOT@/rtl/mvp_pkg.sv @MVP_ROOT@/dv/formal/mvp_fv_clock_gate.sv @MVP_ROOT@/rtl/mvp_func_eval_table.sv @MVP_ROOT@/rtl/mvp_func_eval.sv @MVP_ROOT@/rtl/mvp_alloc_pkg.sv @MVP_ROOT@/rtl/mvp_alloc_cost.sv @MVP_ROOT@/rtl/mvp_alloc_share.sv @MVP_ROOT@/rtl/mvp_alloc_leak.sv @MVP_ROOT@/rtl/mvp_alloc_current.sv @MVP_ROOT@/rtl/mvp_alloc_volt.sv @MVP_ROOT@/rtl/mvp_alloc_htable.sv @MVP_ROOT@/rtl/mvp_alloc_cores.sv @MVP_ROOT@/rtl/mvp_alloc_table.sv @MVP_ROOT@/rtl/mvp_alloc_seq.sv @MVP_ROOT@/rtl/mvp_budget_alloc.sv @MVP_ROOT@/dv/alloc/mvp_fv_alloc_seq.sv
hierarchy -top mvp_fv_alloc_seq
proc

# Early returns in table functions unroll into mux chains with undefined
# inputs. The RTL assigns no X, so these inputs are unreachable.
opt_expr -keepdc -mux_bool -mux_undef
opt_clean

# Clock-gate latches to clock enables, so one global clock remains
opt -keepdc -fast -nosdff -nodffe
formalff -declockgate
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$sr %u %u

# Assertions left for the solver, and the covers of their conditions. The
# rail task adds the table build's entry count, which a_table_queue rests on.
prove: chformal -cover -remove
prove_rail: chformal -cover -remove
~prove_rail: select -assert-count 4 t:$check r:FLAVOR=assert %i
prove_rail: select -assert-count 5 t:$check r:FLAVOR=assert %i
cover: select -assert-count 2 t:$check r:FLAVOR=cover %i
prep -top mvp_fv_alloc_seq

# The rail structure's MF timer is cut to a free value. None of the proved
# properties reads when MF is handed over, a free timer takes every value the
# counter can, and the proof does not have to walk the counter's cycles.
prove_rail: flatten
prove_rail: select -assert-count 1 w:*g_mf_timer.timer_q
prove_rail: cutpoint w:*g_mf_timer.timer_q
