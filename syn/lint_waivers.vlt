// ============================================================================
// lint_waivers.vlt : Verilator lint waivers
// ============================================================================
`verilator_config

// ----------------------------------------------------------------------------
// Packages
// ----------------------------------------------------------------------------
// mvp_pkg holds the register map and formats of every unit, and a top that
// builds only some of the units reads only some of them.
lint_off -rule UNUSEDPARAM -file "*/rtl/mvp_pkg.sv"

// The evaluator's table package is read only by mvp_func_eval, which the top
// does not instantiate yet.
lint_off -rule UNUSEDPARAM -file "*/rtl/mvp_func_eval_table.sv"

// ----------------------------------------------------------------------------
// Top level
// ----------------------------------------------------------------------------
// APB4 protection is ignored by the block (Interface, APB4 port table).
lint_off -rule UNUSEDSIGNAL -file "*/rtl/mvp_pcu.sv" -match "*'apb_pprot_i'*"

// The telemetry input is not built yet, so temperature and snapshot inputs
// end at the top.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/mvp_pcu.sv" -match "*'temp_code_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/mvp_pcu.sv" -match "*'temp_valid_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/mvp_pcu.sv" -match "*'snap_valid_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/mvp_pcu.sv" -match "*'snap_count_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/mvp_pcu.sv" -match "*'snap_last_i'*"

// The estimator and the capping controller are not built yet, so the event
// weights, the limits, the cycle count and their configuration fields have
// no reader.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/mvp_pcu.sv" -match "*'weights'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/mvp_pcu.sv" -match "*'limits'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/mvp_pcu.sv" -match "*'cycle'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/mvp_pcu.sv" -match "*'cfg'*"
