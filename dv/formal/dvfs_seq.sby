# ============================================================================
# dvfs_seq.sby : frequency and voltage invariant at two cores, sequencer
# ============================================================================

[tasks]
prove
cover_fixed
cover_free

[options]
prove: mode prove
prove: depth 2
cover_fixed: mode cover
cover_fixed: vcd off
cover_fixed: depth 46
cover_free: mode cover
cover_free: vcd off
cover_free: depth 60

[engines]
prove: smtbmc bitwuzla
cover_fixed: smtbmc bitwuzla
cover_free: smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -G NUM_CORES=2 -G FREE_TABLE=1 --top mvp_fv_dvfs_seq -I @MVP_ROOT@/rtl @MVP_ROOT@/rtl/mvp_pkg.sv @MVP_ROOT@/rtl/mvp_dvfs_pkg.sv @MVP_ROOT@/dv/formal/mvp_fv_clock_gate.sv @MVP_ROOT@/rtl/mvp_timeout_tick.sv @MVP_ROOT@/rtl/mvp_dvfs_table.sv @MVP_ROOT@/rtl/mvp_dvfs_targets.sv @MVP_ROOT@/rtl/mvp_dvfs_codes.sv @MVP_ROOT@/rtl/mvp_dvfs_vreg.sv @MVP_ROOT@/rtl/mvp_dvfs_ratio.sv @MVP_ROOT@/rtl/mvp_dvfs_rail.sv @MVP_ROOT@/rtl/mvp_dvfs_boot.sv @MVP_ROOT@/rtl/mvp_dvfs_lemmas.sv @MVP_ROOT@/rtl/mvp_dvfs_seq.sv @MVP_ROOT@/dv/formal/mvp_fv_pkg.sv @MVP_ROOT@/dv/formal/mvp_fv_plants.sv @MVP_ROOT@/dv/formal/mvp_fv_dvfs_links.sv @MVP_ROOT@/dv/formal/mvp_fv_dvfs_seq.sv
cover_free: read_slang -D FORMAL -G NUM_CORES=2 -G FREE_TABLE=1 --top mvp_fv_dvfs_seq -I @MVP_ROOT@/rtl @MVP_ROOT@/rtl/mvp_pkg.sv @MVP_ROOT@/rtl/mvp_dvfs_pkg.sv @MVP_ROOT@/dv/formal/mvp_fv_clock_gate.sv @MVP_ROOT@/rtl/mvp_timeout_tick.sv @MVP_ROOT@/rtl/mvp_dvfs_table.sv @MVP_ROOT@/rtl/mvp_dvfs_targets.sv @MVP_ROOT@/rtl/mvp_dvfs_codes.sv @MVP_ROOT@/rtl/mvp_dvfs_vreg.sv @MVP_ROOT@/rtl/mvp_dvfs_ratio.sv @MVP_ROOT@/rtl/mvp_dvfs_rail.sv @MVP_ROOT@/rtl/mvp_dvfs_boot.sv @MVP_ROOT@/rtl/mvp_dvfs_lemmas.sv @MVP_ROOT@/rtl/mvp_dvfs_seq.sv @MVP_ROOT@/dv/formal/mvp_fv_pkg.sv @MVP_ROOT@/dv/formal/mvp_fv_plants.sv @MVP_ROOT@/dv/formal/mvp_fv_dvfs_links.sv @MVP_ROOT@/dv/formal/mvp_fv_dvfs_seq.sv
cover_fixed: read_slang -D FORMAL -G NUM_CORES=2 -G FREE_TABLE=0 --top mvp_fv_dvfs_seq -I @MVP_ROOT@/rtl @MVP_ROOT@/rtl/mvp_pkg.sv @MVP_ROOT@/rtl/mvp_dvfs_pkg.sv @MVP_ROOT@/dv/formal/mvp_fv_clock_gate.sv @MVP_ROOT@/rtl/mvp_timeout_tick.sv @MVP_ROOT@/rtl/mvp_dvfs_table.sv @MVP_ROOT@/rtl/mvp_dvfs_targets.sv @MVP_ROOT@/rtl/mvp_dvfs_codes.sv @MVP_ROOT@/rtl/mvp_dvfs_vreg.sv @MVP_ROOT@/rtl/mvp_dvfs_ratio.sv @MVP_ROOT@/rtl/mvp_dvfs_rail.sv @MVP_ROOT@/rtl/mvp_dvfs_boot.sv @MVP_ROOT@/rtl/mvp_dvfs_lemmas.sv @MVP_ROOT@/rtl/mvp_dvfs_seq.sv @MVP_ROOT@/dv/formal/mvp_fv_pkg.sv @MVP_ROOT@/dv/formal/mvp_fv_plants.sv @MVP_ROOT@/dv/formal/mvp_fv_dvfs_links.sv @MVP_ROOT@/dv/formal/mvp_fv_dvfs_seq.sv
hierarchy -top mvp_fv_dvfs_seq
proc

# Early returns in table functions unroll into mux chains with undefined
# inputs. The RTL assigns no X, so these inputs are unreachable, and folding
# them first keeps the clean-up below from taking minutes.
opt_expr -keepdc -mux_bool -mux_undef
opt_clean

# Clock-gate latches to clock enables, so one global clock remains. The
# flops are kept free of synchronous resets and enables until then, because
# declockgate would otherwise let a synchronous reset act through a closed
# gate.
opt -keepdc -fast -nosdff -nodffe
formalff -declockgate
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$sr %u %u

# One cover per cover task
cover_fixed: chformal -cover -remove c:*c_table_change*
cover_free: chformal -cover -remove c:*c_rail_rise_fall*

# Assertions left for the solver
select -assert-count 32 t:$check r:FLAVOR=assert %i
prep -top mvp_fv_dvfs_seq
