// ============================================================================
// mvp_pcu.sv : Murnavo-PCU top level
// ============================================================================

module mvp_pcu
  import mvp_pkg::*;
#(
    parameter int unsigned NUM_CORES        = 16,
    parameter bit          CURRENT_LIMIT_EN = 1'b1,
    parameter bit          RESIDENCY_EN     = 1'b1,
    parameter bit          CORE_RAIL_EN     = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic         apb_psel_i,
    input  logic         apb_penable_i,
    input  logic         apb_pwrite_i,
    input  addr_t        apb_paddr_i,
    input  logic  [31:0] apb_pwdata_i,
    input  logic  [ 3:0] apb_pstrb_i,
    input  logic  [ 2:0] apb_pprot_i,
    output logic  [31:0] apb_prdata_o,
    output logic         apb_pready_o,
    output logic         apb_pslverr_o,

    // Sensors
    input sensor_code_t [NUM_CORES-1:0] droop_code_i,
    input temp_t        [NUM_CORES-1:0] temp_code_i,
    input logic         [NUM_CORES-1:0] temp_valid_i,

    // Activity snapshots
    output logic         [NUM_CORES-1:0] snap_req_o,
    input  logic         [NUM_CORES-1:0] snap_valid_i,
    output logic         [NUM_CORES-1:0] snap_ready_o,
    input  event_count_t [NUM_CORES-1:0] snap_count_i,
    input  logic         [NUM_CORES-1:0] snap_last_i,

    // Per-core throttle and frequency
    output logic      [NUM_CORES-1:0] stretch_o,
    output throttle_t [NUM_CORES-1:0] throttle_o,
    output ratio_t    [NUM_CORES-1:0] ratio_o,
    output logic      [NUM_CORES-1:0] ratio_req_o,
    input  logic      [NUM_CORES-1:0] ratio_ack_i,

    // Rail
    output vcode_t rail_vcode_o,
    output logic   rail_req_o,
    input  logic   rail_ack_i,

    // Core regulators, held at zero without per-core rails
    output vcode_t [NUM_CORES-1:0] core_vcode_o,
    output logic   [NUM_CORES-1:0] core_vreq_o,
    input  logic   [NUM_CORES-1:0] core_vack_i,

    output logic irq_o,
    output logic shutdown_req_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Timebase
  // ==========================================================================
  pcu_cfg_t        cfg;
  logic            interval_start;
  logic            boundary;
  cycle_t          cycle;
  logic     [ 7:0] period_index;
  logic     [15:0] interval_count;

  mvp_timebase u_timebase (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .period_m1_i     (cfg.period_m1),
      .interval_start_o(interval_start),
      .boundary_o      (boundary),
      .cycle_o         (cycle),
      .period_index_o  (period_index),
      .interval_count_o(interval_count)
  );

  // ==========================================================================
  // Register file
  // ==========================================================================
  core_cfg_t        [NUM_CORES-1:0] core_cfg;
  logic             [NUM_CORES-1:0] droop_written;
  logic                             dvfs_written;
  vf_group_t                        vf_shadow;
  vf_group_t                        vf_active;
  logic                             vf_pending;
  logic                             vf_adopt;
  weights_t                         weights;
  limit_group_t                     limits;
  status_t                          status_set;
  status_t                          status;
  sensor_flags_t    [NUM_CORES-1:0] sensor_flags_set;
  sensor_status_t   [NUM_CORES-1:0] sensor_status;
  core_dvfs_t       [NUM_CORES-1:0] core_dvfs;
  rail_dvfs_t                       rail_dvfs;
  throttle_status_t [NUM_CORES-1:0] throttle_status;
  arb_counters_t    [NUM_CORES-1:0] counters;
  core_thermal_t    [NUM_CORES-1:0] core_thermal;
  snap_status_t     [NUM_CORES-1:0] snap_status;
  core_result_t     [NUM_CORES-1:0] core_result;
  ratio_t           [NUM_CORES-1:0] alloc_ratio;
  pkg_result_t                      pkg_result;
  core_vreg_t       [NUM_CORES-1:0] core_vreg;
  logic             [NUM_CORES-1:0] vreg_timeout;
  logic             [NUM_CORES-1:0] vreg_fault;
  logic                             leak_written;

  mvp_regfile #(
      .NUM_CORES       (NUM_CORES),
      .CURRENT_LIMIT_EN(CURRENT_LIMIT_EN),
      .RESIDENCY_EN    (RESIDENCY_EN),
      .CORE_RAIL_EN    (CORE_RAIL_EN)
  ) u_regfile (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .apb_psel_i        (apb_psel_i),
      .apb_penable_i     (apb_penable_i),
      .apb_pwrite_i      (apb_pwrite_i),
      .apb_paddr_i       (apb_paddr_i),
      .apb_pwdata_i      (apb_pwdata_i),
      .apb_pstrb_i       (apb_pstrb_i),
      .apb_prdata_o      (apb_prdata_o),
      .apb_pready_o      (apb_pready_o),
      .apb_pslverr_o     (apb_pslverr_o),
      .boundary_i        (boundary),
      .period_index_i    (period_index),
      .interval_count_i  (interval_count),
      .cfg_o             (cfg),
      .core_cfg_o        (core_cfg),
      .droop_written_o   (droop_written),
      .dvfs_written_o    (dvfs_written),
      .vf_shadow_o       (vf_shadow),
      .vf_active_o       (vf_active),
      .vf_pending_o      (vf_pending),
      .vf_adopt_i        (vf_adopt),
      .weights_o         (weights),
      .limits_o          (limits),
      .status_set_i      (status_set),
      .status_o          (status),
      .sensor_flags_set_i(sensor_flags_set),
      .sensor_status_i   (sensor_status),
      .core_dvfs_i       (core_dvfs),
      .rail_dvfs_i       (rail_dvfs),
      .throttle_status_i (throttle_status),
      .counters_i        (counters),
      .core_thermal_i    (core_thermal),
      .snap_status_i     (snap_status),
      .core_result_i     (core_result),
      .alloc_ratio_i     (alloc_ratio),
      .pkg_result_i      (pkg_result),
      .core_vreg_i       (core_vreg),
      .vreg_fault_set_i  (vreg_timeout),
      .vreg_fault_o      (vreg_fault),
      .leak_written_o    (leak_written),
      .irq_o             (irq_o)
  );

  // ==========================================================================
  // Droop path, one slice per core
  // ==========================================================================
  throttle_t                 current_level;
  throttle_t [NUM_CORES-1:0] thermal_level;
  throttle_t                 cap_level;
  logic      [NUM_CORES-1:0] droop_onset;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_droop
    droop_bits_t bits;
    droop_trip_t trip;
    droop_code_t code;
    droop_code_t winmin;

    mvp_sensor_fe u_sensor_fe (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .droop_code_i    (droop_code_i[core]),
        .cfg_i           (core_cfg[core].droop),
        .cfg_written_i   (droop_written[core]),
        .interval_start_i(interval_start),
        .interval_count_i(interval_count),
        .bits_o          (bits),
        .code_o          (code),
        .winmin_o        (winmin),
        .flags_o         (sensor_flags_set[core])
    );

    mvp_droop_det u_droop_det (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .bits_i       (bits),
        .cfg_i        (core_cfg[core].droop),
        .cfg_written_i(droop_written[core]),
        .trip_o       (trip)
    );

    mvp_throttle_arb #(
        .CURRENT_LIMIT_EN(CURRENT_LIMIT_EN),
        .RESIDENCY_EN    (RESIDENCY_EN)
    ) u_throttle_arb (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .trip_i               (trip),
        .droop_level_i        (core_cfg[core].droop.throttle),
        .droop_level_written_i(droop_written[core]),
        .current_level_i      (current_level),
        .thermal_level_i      (thermal_level[core]),
        .cap_level_i          (cap_level),
        .dwell_i              (cfg.dwell),
        .clear_droop_counts_i (cfg.clear_droop_counts),
        .clear_residency_i    (cfg.clear_residency),
        .stretch_o            (stretch_o[core]),
        .throttle_o           (throttle_o[core]),
        .droop_onset_o        (droop_onset[core]),
        .status_o             (throttle_status[core]),
        .counters_o           (counters[core])
    );

    assign sensor_status[core] = '{code: code, winmin: winmin, trip: trip};
  end

  // ==========================================================================
  // DVFS sequencer
  // ==========================================================================
  ratio_t      [NUM_CORES-1:0] sw_target;
  target_set_t                 auto_target;
  logic                        auto_target_valid;
  logic                        reg_timeout;
  logic                        clk_timeout;
  vcode_t                      rail_floor;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_sw_target
    assign sw_target[core] = core_cfg[core].alloc.request;
  end


  mvp_dvfs_seq #(
      .NUM_CORES   (NUM_CORES),
      .CORE_RAIL_EN(CORE_RAIL_EN)
  ) u_dvfs_seq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .boundary_i         (boundary),
      .auto_mode_i        (cfg.auto_mode),
      .cfg_written_i      (dvfs_written),
      .reg_timeout_i      (cfg.reg_timeout),
      .clk_timeout_i      (cfg.clk_timeout),
      .core_timeout_i     (cfg.core_timeout),
      .reg_fault_i        (status[StRegFault]),
      .core_fault_i       (vreg_fault),
      .vf_active_i        (vf_active),
      .vf_shadow_i        (vf_shadow),
      .vf_pending_i       (vf_pending),
      .vf_adopt_o         (vf_adopt),
      .sw_target_i        (sw_target),
      .auto_target_i      (auto_target),
      .auto_target_valid_i(auto_target_valid),
      .rail_vcode_o       (rail_vcode_o),
      .rail_req_o         (rail_req_o),
      .rail_ack_i         (rail_ack_i),
      .ratio_o            (ratio_o),
      .ratio_req_o        (ratio_req_o),
      .ratio_ack_i        (ratio_ack_i),
      .core_vcode_o       (core_vcode_o),
      .core_vreq_o        (core_vreq_o),
      .core_vack_i        (core_vack_i),
      .reg_timeout_o      (reg_timeout),
      .clk_timeout_o      (clk_timeout),
      .core_timeout_o     (vreg_timeout),
      .rail_status_o      (rail_dvfs),
      .core_status_o      (core_dvfs),
      .core_vreg_status_o (core_vreg),
      .rail_floor_o       (rail_floor)
  );

  // ==========================================================================
  // Droop latency
  // ==========================================================================
  // A stage-one bit of zero on a level enabled for that sample is a trip of
  // the sample presented one cycle earlier, so both outputs must show it two
  // cycles later.
`ifndef SYNTHESIS
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_latency_check
    logic [1:0] level_enabled;
    logic       level_one_trips;
    logic       level_two_trips;

    assign level_enabled   = g_droop[core].u_droop_det.enable_two_q;
    assign level_one_trips = !g_droop[core].bits.l1_trip && level_enabled[0];
    assign level_two_trips = !g_droop[core].bits.l2_trip && level_enabled[1];

    `MVP_ASSERT(a_droop_stretch_latency, level_one_trips || level_two_trips |-> ##2 stretch_o[core],
                clk_i, rst_ni)
    `MVP_ASSERT(a_droop_throttle_latency,
                level_two_trips |-> ##2 (throttle_o[core] >= $past(
                    g_droop[core].u_throttle_arb.droop_level_q[2]
                )),
                clk_i, rst_ni)
  end
`endif

  // ==========================================================================
  // Telemetry input
  // ==========================================================================
  logic                       beat_valid;
  snap_beat_t                 beat;
  logic                       drain_done;
  logic       [NUM_CORES-1:0] interval_stale;
  logic                       stale_set;
  temp_filt_t                 max_temp;
  logic                       hot_set;
  logic                       critical_set;

  mvp_telemetry_in #(
      .NUM_CORES(NUM_CORES)
  ) u_telemetry_in (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .interval_start_i(interval_start),
      .cycle_i         (cycle),
      .telem_cfg_i     (cfg.telem),
      .thermal_cfg_i   (cfg.thermal),
      .snap_req_o      (snap_req_o),
      .snap_valid_i    (snap_valid_i),
      .snap_ready_o    (snap_ready_o),
      .snap_count_i    (snap_count_i),
      .snap_last_i     (snap_last_i),
      .temp_code_i     (temp_code_i),
      .temp_valid_i    (temp_valid_i),
      .beat_valid_o    (beat_valid),
      .beat_o          (beat),
      .drain_done_o    (drain_done),
      .stale_o         (interval_stale),
      .snap_status_o   (snap_status),
      .stale_set_o     (stale_set),
      .core_thermal_o  (core_thermal),
      .thermal_level_o (thermal_level),
      .max_temp_o      (max_temp),
      .hot_set_o       (hot_set),
      .critical_set_o  (critical_set),
      .shutdown_req_o  (shutdown_req_o)
  );

  // ==========================================================================
  // Power estimator
  // ==========================================================================
  ratio_t      [NUM_CORES-1:0] ack_ratio;
  vcode_t      [NUM_CORES-1:0] ack_core_vcode;
  logic                        dyn_valid;
  core_power_t                 dyn_power;
  logic                        est_done;
  core_est_t   [NUM_CORES-1:0] core_est;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_ack_ratio
    assign ack_ratio[core]      = core_dvfs[core].ack;
    assign ack_core_vcode[core] = core_vreg[core].ack;
  end

  mvp_power_est #(
      .NUM_CORES   (NUM_CORES),
      .CORE_RAIL_EN(CORE_RAIL_EN)
  ) u_power_est (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .interval_start_i(interval_start),
      .rail_code_i     (rail_dvfs.ack),
      .core_vcode_i    (ack_core_vcode),
      .ratio_i         (ack_ratio),
      .weights_i       (weights),
      .power_scale_i   (cfg.window.power_scale),
      .beat_valid_i    (beat_valid),
      .beat_i          (beat),
      .drain_done_i    (drain_done),
      .stale_i         (interval_stale),
      .dyn_valid_o     (dyn_valid),
      .dyn_o           (dyn_power),
      .done_o          (est_done),
      .est_o           (core_est)
  );

  // ==========================================================================
  // Function evaluator, leakage first
  // ==========================================================================
  logic      [EvalClients-1:0] eval_req_valid;
  logic      [EvalClients-1:0] eval_req_ready;
  eval_req_t [EvalClients-1:0] eval_req;
  logic                        eval_rsp_valid;
  eval_rsp_t                   eval_rsp;

  mvp_func_eval u_func_eval (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(eval_req_valid),
      .req_ready_o(eval_req_ready),
      .req_i      (eval_req),
      .rsp_valid_o(eval_rsp_valid),
      .rsp_o      (eval_rsp)
  );

  // ==========================================================================
  // Leakage and package current
  // ==========================================================================
  temp_filt_t [NUM_CORES-1:0] core_temp;
  power_t     [NUM_CORES-1:0] leak_power;
  current_t   [NUM_CORES-1:0] core_current;
  power_t     [NUM_CORES-1:0] temp_factor;
  logic                       pkg_valid;
  power_t                     pkg_power;
  current_t                   pkg_current;
  cycle_t                     busy_end;
  vcode_t                     interval_rail;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_temp
    assign core_temp[core] = core_thermal[core].temp;
  end

  mvp_leak_current #(
      .NUM_CORES       (NUM_CORES),
      .CURRENT_LIMIT_EN(CURRENT_LIMIT_EN),
      .CORE_RAIL_EN    (CORE_RAIL_EN)
  ) u_leak_current (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .interval_start_i(interval_start),
      .cycle_i         (cycle),
      .leak_cfg_i      (cfg.leak),
      .rail_code_i     (rail_dvfs.ack),
      .core_vcode_i    (ack_core_vcode),
      .temp_i          (core_temp),
      .eval_req_valid_o(eval_req_valid[ClientLeak]),
      .eval_req_ready_i(eval_req_ready[ClientLeak]),
      .eval_req_o      (eval_req[ClientLeak]),
      .eval_rsp_valid_i(eval_rsp_valid),
      .eval_rsp_i      (eval_rsp),
      .dyn_valid_i     (dyn_valid),
      .dyn_i           (dyn_power),
      .est_done_i      (est_done),
      .leak_power_o    (leak_power),
      .core_current_o  (core_current),
      .temp_factor_o   (temp_factor),
      .pkg_valid_o     (pkg_valid),
      .pkg_power_o     (pkg_power),
      .pkg_current_o   (pkg_current),
      .busy_end_o      (busy_end),
      .rail_code_o     (interval_rail)
  );

`ifndef SYNTHESIS
  `MVP_ASSERT(a_pkg_final_before_window, pkg_valid |-> (cycle < WindowCycle), clk_i, rst_ni)
`endif

  // ==========================================================================
  // Window monitor
  // ==========================================================================
  power_t   window_power;
  current_t window_current;
  power_t   short_avg;
  power_t   long_avg;
  energy_t  energy;
  cycle_t   window_busy_end;
  logic     current_active;
  logic     current_set;

  mvp_window_mon #(
      .CURRENT_LIMIT_EN(CURRENT_LIMIT_EN),
      .CORE_RAIL_EN    (CORE_RAIL_EN)
  ) u_window_mon (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cycle_i         (cycle),
      .window_cfg_i    (cfg.window),
      .peak_current_i  (limits.peak_current),
      .current_hyst_i  (limits.current_hyst),
      .current_level_i (cfg.current_level),
      .pkg_power_i     (pkg_power),
      .pkg_current_i   (pkg_current),
      .busy_end_i      (busy_end),
      .pkg_power_o     (window_power),
      .pkg_current_o   (window_current),
      .short_avg_o     (short_avg),
      .long_avg_o      (long_avg),
      .energy_o        (energy),
      .busy_end_o      (window_busy_end),
      .current_level_o (current_level),
      .current_active_o(current_active),
      .current_set_o   (current_set)
  );

  // ==========================================================================
  // Held set
  // ==========================================================================
  held_set_t held;

  mvp_held_set #(
      .NUM_CORES(NUM_CORES)
  ) u_held_set (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .boundary_i   (boundary),
      .est_i        (core_est),
      .leak_power_i (leak_power),
      .current_i    (core_current),
      .temp_factor_i(temp_factor),
      .rail_code_i  (interval_rail),
      .rail_floor_i (rail_floor),
      .pkg_power_i  (window_power),
      .pkg_current_i(window_current),
      .short_avg_i  (short_avg),
      .long_avg_i   (long_avg),
      .max_temp_i   (max_temp),
      .held_o       (held),
      .core_result_o(core_result)
  );

  // ==========================================================================
  // Control path
  // ==========================================================================
  // The held set is copied in the boundary cycle, so the control path starts
  // one cycle later
  logic                       control_start_q;
  power_t                     budget;
  logic                       budget_valid;
  power_t                     granted_sum;
  power_t                     min_feasible;
  logic                       min_feasible_valid;
  logic       [          1:0] limiting_loop;
  logic                       floor_conflict;
  logic                       cap_rise;
  alloc_cfg_t [NUM_CORES-1:0] alloc_cfg;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_alloc_cfg
    assign alloc_cfg[core] = core_cfg[core].alloc;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_start_q <= 1'b0;
    end else begin
      control_start_q <= boundary;
    end
  end

  mvp_budget_alloc #(
      .NUM_CORES   (NUM_CORES),
      .CORE_RAIL_EN(CORE_RAIL_EN)
  ) u_budget_alloc (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .start_i             (control_start_q),
      .held_i              (held),
      .alloc_cfg_i         (alloc_cfg),
      .vf_active_i         (vf_active),
      .power_scale_i       (cfg.window.power_scale),
      .coef_v_i            (cfg.leak.coef_v),
      .v0_i                (cfg.leak.v0),
      .table_changed_i     (vf_adopt || leak_written),
      .min_feasible_o      (min_feasible),
      .min_feasible_valid_o(min_feasible_valid),
      .budget_i            (budget),
      .budget_valid_i      (budget_valid),
      .eval_req_valid_o    (eval_req_valid[ClientAlloc]),
      .eval_req_ready_i    (eval_req_ready[ClientAlloc]),
      .eval_req_o          (eval_req[ClientAlloc]),
      .eval_rsp_valid_i    (eval_rsp_valid),
      .eval_rsp_i          (eval_rsp),
      .target_o            (auto_target),
      .target_valid_o      (auto_target_valid),
      .alloc_ratio_o       (alloc_ratio),
      .granted_sum_o       (granted_sum),
      .floor_conflict_o    (floor_conflict)
  );

  mvp_cap_ctrl u_cap_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (min_feasible_valid),
      .min_feasible_i (min_feasible),
      .short_avg_i    (held.short_avg),
      .long_avg_i     (held.long_avg),
      .max_temp_i     (held.max_temp),
      .limits_i       (limits),
      .budget_o       (budget),
      .budget_valid_o (budget_valid),
      .limiting_loop_o(limiting_loop),
      .cap_level_o    (cap_level),
      .cap_rise_o     (cap_rise)
  );

  // ==========================================================================
  // Status sets
  // ==========================================================================
  always_comb begin
    status_set                  = '0;
    status_set[StRegFault]      = reg_timeout;
    status_set[StClkFault]      = clk_timeout;
    status_set[StDroop]         = |droop_onset;
    status_set[StHot]           = hot_set;
    status_set[StCritical]      = critical_set;
    status_set[StStale]         = stale_set;
    status_set[StFloorConflict] = floor_conflict;
    status_set[StCurrent]       = current_set;
    status_set[StCap]           = cap_rise;
    status_set[StCoreFault]     = |vreg_timeout;
    for (int core = 0; core < NUM_CORES; core++) begin
      status_set[StSensor] |= sensor_flags_set[core].all_ones | sensor_flags_set[core].all_zeros;
    end
  end

  // ==========================================================================
  // Package results
  // ==========================================================================
  always_comb begin
    pkg_result                  = '0;
    pkg_result.pkg_power        = window_power;
    pkg_result.pkg_current      = window_current;
    pkg_result.short_avg        = short_avg;
    pkg_result.long_avg         = long_avg;
    pkg_result.energy           = energy;
    pkg_result.budget           = budget;
    pkg_result.granted_sum      = granted_sum;
    pkg_result.min_feasible     = min_feasible;
    pkg_result.cap_level        = cap_level;
    pkg_result.limiting_loop    = limiting_loop;
    pkg_result.current_throttle = current_active;
    pkg_result.max_temp         = max_temp;
    pkg_result.busy_end         = window_busy_end;
  end

endmodule
