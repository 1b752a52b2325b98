// ============================================================================
// mvp_telemetry_in.sv : activity snapshots and thermal input
// ============================================================================

module mvp_telemetry_in
  import mvp_pkg::*;
#(
    parameter int unsigned NUM_CORES = 16
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          interval_start_i,
    input  cycle_t                        cycle_i,
    input  telem_cfg_t                    telem_cfg_i,
    input  thermal_cfg_t                  thermal_cfg_i,
    output logic          [NUM_CORES-1:0] snap_req_o,
    input  logic          [NUM_CORES-1:0] snap_valid_i,
    output logic          [NUM_CORES-1:0] snap_ready_o,
    input  event_count_t  [NUM_CORES-1:0] snap_count_i,
    input  logic          [NUM_CORES-1:0] snap_last_i,
    input  temp_t         [NUM_CORES-1:0] temp_code_i,
    input  logic          [NUM_CORES-1:0] temp_valid_i,
    output logic                          beat_valid_o,
    output snap_beat_t                    beat_o,
    output logic                          drain_done_o,
    output logic          [NUM_CORES-1:0] stale_o,
    output snap_status_t  [NUM_CORES-1:0] snap_status_o,
    output logic                          stale_set_o,
    output core_thermal_t [NUM_CORES-1:0] core_thermal_o,
    output throttle_t     [NUM_CORES-1:0] thermal_level_o,
    output temp_filt_t                    max_temp_o,
    output logic                          hot_set_o,
    output logic                          critical_set_o,
    output logic                          shutdown_req_o
);

  mvp_snap_engine #(
      .NUM_CORES(NUM_CORES)
  ) u_snap_engine (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .interval_start_i    (interval_start_i),
      .cycle_i             (cycle_i),
      .first_beat_timeout_i(telem_cfg_i.first_beat_timeout),
      .stall_limit_i       (telem_cfg_i.stall_limit),
      .snap_req_o          (snap_req_o),
      .snap_valid_i        (snap_valid_i),
      .snap_ready_o        (snap_ready_o),
      .snap_count_i        (snap_count_i),
      .snap_last_i         (snap_last_i),
      .beat_valid_o        (beat_valid_o),
      .beat_o              (beat_o),
      .drain_done_o        (drain_done_o),
      .stale_o             (stale_o),
      .snap_status_o       (snap_status_o),
      .stale_set_o         (stale_set_o)
  );

  mvp_thermal #(
      .NUM_CORES(NUM_CORES)
  ) u_thermal (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .filter_shift_i (telem_cfg_i.temp_filter_shift),
      .thermal_cfg_i  (thermal_cfg_i),
      .temp_code_i    (temp_code_i),
      .temp_valid_i   (temp_valid_i),
      .core_thermal_o (core_thermal_o),
      .thermal_level_o(thermal_level_o),
      .max_temp_o     (max_temp_o),
      .hot_set_o      (hot_set_o),
      .critical_set_o (critical_set_o),
      .shutdown_req_o (shutdown_req_o)
  );

endmodule
