# ============================================================================
# dvfs_rails.sby : per-core rail invariant at two cores, sequencer
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: vcd off
cover: depth 70

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -G NUM_CORES=2 --top mvp_fv_dvfs_rails -I @MVP_ROOT@/rtl @MVP_ROOT@/rtl/mvp_pkg.sv @MVP_ROOT@/rtl/mvp_dvfs_pkg.sv @MVP_ROOT@/dv/formal/mvp_fv_clock_gate.sv @MVP_ROOT@/rtl/mvp_timeout_tick.sv @MVP_ROOT@/rtl/mvp_dvfs_table.sv @MVP_ROOT@/rtl/mvp_dvfs_targets.sv @MVP_ROOT@/rtl/mvp_dvfs_codes.sv @MVP_ROOT@/rtl/mvp_dvfs_vreg.sv @MVP_ROOT@/rtl/mvp_dvfs_ratio.sv @MVP_ROOT@/rtl/mvp_dvfs_rail.sv @MVP_ROOT@/rtl/mvp_dvfs_boot.sv @MVP_ROOT@/rtl/mvp_dvfs_lemmas.sv @MVP_ROOT@/rtl/mvp_dvfs_seq.sv @MVP_ROOT@/dv/formal/mvp_fv_pkg.sv @MVP_ROOT@/dv/formal/mvp_fv_plants.sv @MVP_ROOT@/dv/formal/mvp_fv_vreg_plants.sv @MVP_ROOT@/dv/formal/mvp_fv_vreg_lemmas.sv @MVP_ROOT@/dv/formal/mvp_fv_dvfs_rails.sv
hierarchy -top mvp_fv_dvfs_rails
proc

# Early returns in table functions unroll into mux chains with undefined
# inputs. The RTL assigns no X, so these inputs are unreachable, and folding
# them first keeps the clean-up below from taking minutes.
opt_expr -keepdc -mux_bool -mux_undef
opt_clean

# Clock-gate latches to clock enables, so one global clock remains
opt -keepdc -fast -nosdff -nodffe
formalff -declockgate
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$sr %u %u

# Assertions left for the solver
select -assert-count 38 t:$check r:FLAVOR=assert %i
prep -top mvp_fv_dvfs_rails
