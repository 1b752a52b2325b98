# ============================================================================
# alloc_waits.sby : allocator setup waits with per-core rails at two cores
# ============================================================================

[tasks]
prove
cover
reach_weights reach
reach_freed reach

[options]
prove: mode prove
# A wait implies its decision point, which the reach tasks find no earlier
# than step 189, so the cover search checks from step 185
cover: mode cover
cover: depth 200
cover: skip 185
cover: vcd off
cover: expect fail
reach: mode bmc
reach: depth 200
reach: vcd_sim on
reach: expect fail

[engines]
prove: abc pdr
cover: smtbmc bitwuzla
reach: abc bmc3

[script]
~reach: read_slang -D FORMAL -G NUM_CORES=2 -G CORE_RAIL_EN=1 --top mvp_fv_alloc_seq -I @MVP_ROOT@/rtl @MVP_ROOT@/rtl/mvp_pkg.sv @MVP_ROOT@/dv/formal/mvp_fv_clock_gate.sv @MVP_ROOT@/rtl/mvp_func_eval_table.sv @MVP_ROOT@/rtl/mvp_func_eval.sv @MVP_ROOT@/rtl/mvp_alloc_pkg.sv @MVP_ROOT@/rtl/mvp_alloc_cost.sv @MVP_ROOT@/rtl/mvp_alloc_share.sv @MVP_ROOT@/rtl/mvp_alloc_leak.sv @MVP_ROOT@/rtl/mvp_alloc_current.sv @MVP_ROOT@/rtl/mvp_alloc_volt.sv @MVP_ROOT@/rtl/mvp_alloc_htable.sv @MVP_ROOT@/rtl/mvp_alloc_cores.sv @MVP_ROOT@/rtl/mvp_alloc_table.sv @MVP_ROOT@/rtl/mvp_alloc_seq.sv @MVP_ROOT@/rtl/mvp_budget_alloc.sv @MVP_ROOT@/dv/alloc/mvp_fv_alloc_seq.sv @MVP_ROOT@/dv/alloc/mvp_fv_alloc_waits.sv
reach: read_slang -D FORMAL -D MVP_FV_REACH -G NUM_CORES=2 -G CORE_RAIL_EN=1 --top mvp_fv_alloc_seq -I @MVP_ROOT@/rtl @MVP_ROOT@/rtl/mvp_pkg.sv @MVP_ROOT@/dv/formal/mvp_fv_clock_gate.sv @MVP_ROOT@/rtl/mvp_func_eval_table.sv @MVP_ROOT@/rtl/mvp_func_eval.sv @MVP_ROOT@/rtl/mvp_alloc_pkg.sv @MVP_ROOT@/rtl/mvp_alloc_cost.sv @MVP_ROOT@/rtl/mvp_alloc_share.sv @MVP_ROOT@/rtl/mvp_alloc_leak.sv @MVP_ROOT@/rtl/mvp_alloc_current.sv @MVP_ROOT@/rtl/mvp_alloc_volt.sv @MVP_ROOT@/rtl/mvp_alloc_htable.sv @MVP_ROOT@/rtl/mvp_alloc_cores.sv @MVP_ROOT@/rtl/mvp_alloc_table.sv @MVP_ROOT@/rtl/mvp_alloc_seq.sv @MVP_ROOT@/rtl/mvp_budget_alloc.sv @MVP_ROOT@/dv/alloc/mvp_fv_alloc_seq.sv @MVP_ROOT@/dv/alloc/mvp_fv_alloc_waits.sv
hierarchy -top mvp_fv_alloc_seq
proc

# The datapath results that steer the sequencer are cut to free values. The
# two waits turn on the request register, the evaluator and the valid
# pipeline of the current budget, which none of these results drive, and a
# free input takes every value the datapath can, so a proof with the cuts
# holds for the design. Without them pdr does not finish in 30 minutes.
select -assert-count 14 w:u_budget_alloc.u_seq.over_budget_i w:u_budget_alloc.u_seq.trial_yes_i w:u_budget_alloc.u_seq.step_fits_i w:u_budget_alloc.u_seq.step_last_i w:u_budget_alloc.u_seq.weights_zero_i w:u_budget_alloc.u_seq.freed_zero_i w:u_budget_alloc.u_seq.search_code_i w:u_budget_alloc.u_seq.code_lo_i w:u_budget_alloc.u_seq.code_floor_i w:u_budget_alloc.u_seq.ratio_lo_i w:u_budget_alloc.u_seq.rmax_i w:u_budget_alloc.u_seq.vmax_i w:u_budget_alloc.u_seq.cost_idle_i w:u_budget_alloc.u_seq.share_idle_i
cutpoint w:u_budget_alloc.u_seq.over_budget_i w:u_budget_alloc.u_seq.trial_yes_i w:u_budget_alloc.u_seq.step_fits_i w:u_budget_alloc.u_seq.step_last_i w:u_budget_alloc.u_seq.weights_zero_i w:u_budget_alloc.u_seq.freed_zero_i w:u_budget_alloc.u_seq.search_code_i w:u_budget_alloc.u_seq.code_lo_i w:u_budget_alloc.u_seq.code_floor_i w:u_budget_alloc.u_seq.ratio_lo_i w:u_budget_alloc.u_seq.rmax_i w:u_budget_alloc.u_seq.vmax_i w:u_budget_alloc.u_seq.cost_idle_i w:u_budget_alloc.u_seq.share_idle_i

# Early returns in table functions unroll into mux chains with undefined
# inputs. The RTL assigns no X, so these inputs are unreachable.
opt_expr -keepdc -mux_bool -mux_undef
opt_clean

# Clock-gate latches to clock enables, so one global clock remains
opt -keepdc -fast -nosdff -nodffe
formalff -declockgate
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$sr %u %u

# The wrapper's assumptions stay and its own properties go
chformal -assert -cover -remove t:$check c:*.u_fv_waits.* %d

# The proof keeps the two waits stated as never taken, the cover search the
# two waits taken, and each reach task one decision point stated as never
# reached
prove: chformal -cover -remove
cover: chformal -assert -remove
reach: chformal -cover -remove
reach_weights: chformal -assert -remove c:*.a_freed_post_never
reach_freed: chformal -assert -remove c:*.a_weights_decided_never
prove: select -assert-count 2 t:$check r:FLAVOR=assert %i
cover: select -assert-count 2 t:$check r:FLAVOR=cover %i
reach: select -assert-count 1 t:$check r:FLAVOR=assert %i
prove: select -assert-none t:$check r:FLAVOR=cover %i
cover: select -assert-none t:$check r:FLAVOR=assert %i
reach: select -assert-none t:$check r:FLAVOR=cover %i
prep -top mvp_fv_alloc_seq

# The MF timer is cut to a free value, as in prove_rail of alloc_seq.sby
flatten
select -assert-count 1 w:*g_mf_timer.timer_q
cutpoint w:*g_mf_timer.timer_q
