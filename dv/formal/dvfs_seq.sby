# ============================================================================
# dvfs_seq.sby : frequency and voltage invariant at two cores, sequencer
# ============================================================================

[tasks]
bmc_fixed
cover_fixed

[options]
bmc_fixed: mode bmc
bmc_fixed: depth 46
cover_fixed: mode cover
cover_fixed: vcd off
cover_fixed: depth 46

[engines]
bmc_fixed: smtbmc --nopresat bitwuzla
cover_fixed: smtbmc bitwuzla

[script]
read_slang -D FORMAL -G NUM_CORES=2 -G FREE_TABLE=0 --top mvp_fv_dvfs_seq -I @MVP_ROOT@/rtl @MVP_ROOT@/rtl/mvp_pkg.sv @MVP_ROOT@/dv/formal/mvp_fv_clock_gate.sv @MVP_ROOT@/rtl/mvp_dvfs_table.sv @MVP_ROOT@/rtl/mvp_dvfs_seq.sv @MVP_ROOT@/dv/formal/mvp_fv_plants.sv @MVP_ROOT@/dv/formal/mvp_fv_dvfs_seq.sv
hierarchy -top mvp_fv_dvfs_seq
proc

# Clock-gate latches to clock enables, so one global clock remains
opt -keepdc -fast
formalff -declockgate
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$sr %u %u

# Assertions left for the solver
select -assert-count 7 t:$check r:FLAVOR=assert %i
prep -top mvp_fv_dvfs_seq
