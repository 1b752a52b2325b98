// ============================================================================
// mvp_pcu.sv : Murnavo-PCU top level
// ============================================================================

module mvp_pcu
  import mvp_pkg::*;
#(
    parameter int unsigned NUM_CORES        = 16,
    parameter bit          CURRENT_LIMIT_EN = 1'b1,
    parameter bit          RESIDENCY_EN     = 1'b1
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

  mvp_regfile #(
      .NUM_CORES       (NUM_CORES),
      .CURRENT_LIMIT_EN(CURRENT_LIMIT_EN),
      .RESIDENCY_EN    (RESIDENCY_EN)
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
      .irq_o             (irq_o)
  );

  // ==========================================================================
  // Droop path, one slice per core
  // ==========================================================================
  // Sources of units that are not built yet stay idle
  throttle_t                 current_level;
  throttle_t [NUM_CORES-1:0] thermal_level;
  throttle_t                 cap_level;
  logic      [NUM_CORES-1:0] droop_onset;

  assign current_level = '0;
  assign thermal_level = '0;
  assign cap_level     = '0;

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
        .interval_start_i(interval_start),
        .interval_count_i(interval_count),
        .bits_o          (bits),
        .code_o          (code),
        .winmin_o        (winmin),
        .flags_o         (sensor_flags_set[core])
    );

    mvp_droop_det u_droop_det (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .bits_i(bits),
        .cfg_i (core_cfg[core].droop),
        .trip_o(trip)
    );

    mvp_throttle_arb #(
        .CURRENT_LIMIT_EN(CURRENT_LIMIT_EN),
        .RESIDENCY_EN    (RESIDENCY_EN)
    ) u_throttle_arb (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .trip_i              (trip),
        .droop_level_i       (core_cfg[core].droop.throttle),
        .current_level_i     (current_level),
        .thermal_level_i     (thermal_level[core]),
        .cap_level_i         (cap_level),
        .dwell_i             (cfg.dwell),
        .clear_droop_counts_i(cfg.clear_droop_counts),
        .clear_residency_i   (cfg.clear_residency),
        .stretch_o           (stretch_o[core]),
        .throttle_o          (throttle_o[core]),
        .droop_onset_o       (droop_onset[core]),
        .status_o            (throttle_status[core]),
        .counters_o          (counters[core])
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

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_sw_target
    assign sw_target[core] = core_cfg[core].alloc.request;
  end

  // Allocator not built yet
  assign auto_target       = '0;
  assign auto_target_valid = 1'b0;
  assign alloc_ratio       = '0;

  mvp_dvfs_seq #(
      .NUM_CORES(NUM_CORES)
  ) u_dvfs_seq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .boundary_i         (boundary),
      .auto_mode_i        (cfg.auto_mode),
      .reg_timeout_i      (cfg.reg_timeout),
      .clk_timeout_i      (cfg.clk_timeout),
      .reg_fault_i        (status[StRegFault]),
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
      .reg_timeout_o      (reg_timeout),
      .clk_timeout_o      (clk_timeout),
      .rail_status_o      (rail_dvfs),
      .core_status_o      (core_dvfs)
  );

  // ==========================================================================
  // Status sets
  // ==========================================================================
  always_comb begin
    status_set             = '0;
    status_set[StRegFault] = reg_timeout;
    status_set[StClkFault] = clk_timeout;
    status_set[StDroop]    = |droop_onset;
    for (int core = 0; core < NUM_CORES; core++) begin
      status_set[StSensor] |= sensor_flags_set[core].all_ones | sensor_flags_set[core].all_zeros;
    end
  end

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
  // Interval and control paths, not built yet
  // ==========================================================================
  assign snap_req_o     = '0;
  assign snap_ready_o   = '0;
  assign shutdown_req_o = 1'b0;
  assign core_thermal   = '0;
  assign snap_status    = '0;
  assign core_result    = '0;
  assign pkg_result     = '0;

endmodule
