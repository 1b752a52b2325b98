# ============================================================================
# dvfs_top.sby : frequency and voltage invariant at two cores, top level
# ============================================================================

[tasks]
prove

[options]
prove: mode prove
prove: depth 4

[engines]
prove: smtbmc bitwuzla

[script]
read_slang -D FORMAL -G NUM_CORES=2 --top mvp_fv_dvfs_top -f @FORMAL_F@ @MVP_ROOT@/dv/formal/mvp_fv_pkg.sv @MVP_ROOT@/dv/formal/mvp_fv_apb_rules.sv @MVP_ROOT@/dv/formal/mvp_fv_plants.sv @MVP_ROOT@/dv/formal/mvp_fv_dvfs_links.sv @MVP_ROOT@/dv/formal/mvp_fv_dvfs_top.sv
hierarchy -top mvp_fv_dvfs_top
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

# Assertions left for the solver
select -assert-count 28 t:$check r:FLAVOR=assert %i
prep -top mvp_fv_dvfs_top
