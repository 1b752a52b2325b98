// Murnavo-PCU source list, in compile order
+incdir+${MVP_ROOT}/rtl
${MVP_ROOT}/rtl/mvp_pkg.sv
${MVP_ROOT}/rtl/mvp_clock_gate.sv
${MVP_ROOT}/rtl/mvp_gated_reg.sv
${MVP_ROOT}/rtl/mvp_timebase.sv
${MVP_ROOT}/rtl/mvp_regfile_pkg.sv
${MVP_ROOT}/rtl/mvp_regfile_core.sv
${MVP_ROOT}/rtl/mvp_regfile_groups.sv
${MVP_ROOT}/rtl/mvp_regfile_config.sv
${MVP_ROOT}/rtl/mvp_regfile_status.sv
${MVP_ROOT}/rtl/mvp_regfile.sv
${MVP_ROOT}/rtl/mvp_sensor_fe.sv
${MVP_ROOT}/rtl/mvp_droop_det.sv
${MVP_ROOT}/rtl/mvp_throttle_arb.sv
${MVP_ROOT}/rtl/mvp_dvfs_pkg.sv
${MVP_ROOT}/rtl/mvp_timeout_tick.sv
${MVP_ROOT}/rtl/mvp_dvfs_table.sv
${MVP_ROOT}/rtl/mvp_dvfs_targets.sv
${MVP_ROOT}/rtl/mvp_dvfs_codes.sv
${MVP_ROOT}/rtl/mvp_dvfs_vreg.sv
${MVP_ROOT}/rtl/mvp_dvfs_ratio.sv
${MVP_ROOT}/rtl/mvp_dvfs_rail.sv
${MVP_ROOT}/rtl/mvp_dvfs_boot.sv
${MVP_ROOT}/rtl/mvp_dvfs_lemmas.sv
${MVP_ROOT}/rtl/mvp_dvfs_seq.sv
${MVP_ROOT}/rtl/mvp_func_eval_table.sv
${MVP_ROOT}/rtl/mvp_func_eval.sv
${MVP_ROOT}/rtl/mvp_alloc_pkg.sv
${MVP_ROOT}/rtl/mvp_alloc_cost.sv
${MVP_ROOT}/rtl/mvp_alloc_share.sv
${MVP_ROOT}/rtl/mvp_alloc_leak.sv
${MVP_ROOT}/rtl/mvp_alloc_current.sv
${MVP_ROOT}/rtl/mvp_alloc_volt.sv
${MVP_ROOT}/rtl/mvp_alloc_htable.sv
${MVP_ROOT}/rtl/mvp_alloc_cores.sv
${MVP_ROOT}/rtl/mvp_alloc_table.sv
${MVP_ROOT}/rtl/mvp_alloc_seq.sv
${MVP_ROOT}/rtl/mvp_budget_alloc.sv
${MVP_ROOT}/rtl/mvp_power_est.sv
${MVP_ROOT}/rtl/mvp_cap_ctrl.sv
${MVP_ROOT}/rtl/mvp_snap_engine.sv
${MVP_ROOT}/rtl/mvp_thermal.sv
${MVP_ROOT}/rtl/mvp_telemetry_in.sv
${MVP_ROOT}/rtl/mvp_leak_eval.sv
${MVP_ROOT}/rtl/mvp_leak_package.sv
${MVP_ROOT}/rtl/mvp_leak_current.sv
${MVP_ROOT}/rtl/mvp_window_mon.sv
${MVP_ROOT}/rtl/mvp_held_set.sv
${MVP_ROOT}/rtl/mvp_pcu.sv
