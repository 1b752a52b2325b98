# ============================================================================
# droop_path.sby : droop latency on the droop path, both builds, unbounded
# ============================================================================

[tasks]
default
minimal

[options]
mode prove
depth 8

[engines]
# PDR, because the registers that hold configuration between write strobes
# make the proof fail k-induction at any depth
abc pdr

[script]
default: read_slang -D FORMAL -G CURRENT_LIMIT_EN=1 -G RESIDENCY_EN=1 --top mvp_fv_droop_path -I @MVP_ROOT@/rtl @MVP_ROOT@/rtl/mvp_pkg.sv @MVP_ROOT@/dv/formal/mvp_fv_clock_gate.sv @MVP_ROOT@/rtl/mvp_sensor_fe.sv @MVP_ROOT@/rtl/mvp_droop_det.sv @MVP_ROOT@/rtl/mvp_throttle_arb.sv @MVP_ROOT@/dv/formal/mvp_fv_pkg.sv @MVP_ROOT@/dv/formal/mvp_fv_droop_path.sv
minimal: read_slang -D FORMAL -G CURRENT_LIMIT_EN=0 -G RESIDENCY_EN=0 --top mvp_fv_droop_path -I @MVP_ROOT@/rtl @MVP_ROOT@/rtl/mvp_pkg.sv @MVP_ROOT@/dv/formal/mvp_fv_clock_gate.sv @MVP_ROOT@/rtl/mvp_sensor_fe.sv @MVP_ROOT@/rtl/mvp_droop_det.sv @MVP_ROOT@/rtl/mvp_throttle_arb.sv @MVP_ROOT@/dv/formal/mvp_fv_pkg.sv @MVP_ROOT@/dv/formal/mvp_fv_droop_path.sv
hierarchy -top mvp_fv_droop_path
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
select -assert-count 2 t:$check r:FLAVOR=assert %i
prep -top mvp_fv_droop_path
