// ============================================================================
// deposit.vlt : counters the testbench writes directly
// ============================================================================
`verilator_config

public_flat_rw -module "mvp_throttle_arb" -var "droop_count_q"
public_flat_rw -module "mvp_throttle_arb" -var "residency_q"
public_flat_rw -module "mvp_window_mon" -var "energy_q"
