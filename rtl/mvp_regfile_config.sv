// ============================================================================
// mvp_regfile_config.sv : global configuration registers
// ============================================================================

module mvp_regfile_config
  import mvp_pkg::*;
#(
    parameter bit CURRENT_LIMIT_EN = 1'b1,
    parameter bit RESIDENCY_EN     = 1'b1,
    parameter bit CORE_RAIL_EN     = 1'b1
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Accepted write in its access cycle, registered address
    input logic         wr_en_i,
    input addr_t        addr_i,
    input logic  [31:0] wdata_i,

    output pcu_cfg_t cfg_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam pcu_cfg_t CfgReset = '{
      lock: 1'b0,
      auto_mode: 1'b0,
      period_m1: 8'h07,
      reg_timeout: 16'h2000,
      clk_timeout: 16'h0400,
      core_timeout: CORE_RAIL_EN ? 16'h2000 : 16'h0000,
      dwell: 8'h10,
      current_level: CURRENT_LIMIT_EN ? 3'd4 : 3'd0,
      clear_droop_counts: 1'b0,
      clear_residency: 1'b0,
      telem: '{first_beat_timeout: 6'h30, stall_limit: 6'h08, temp_filter_shift: 3'd2},
      thermal: '{hot: 8'h8C, critical: 8'h9B, hot_throttle: 3'd4, hot_hyst: 4'd2},
      leak: '{l0: 20'h00200, coef_t: 16'h0000, coef_v: 16'h0000, t0: 8'h41, v0: 8'hB4},
      window: '{short_shift: 5'h08, long_shift: 5'h0E, power_scale: 16'h0100}
  };

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic                lock_q;
  logic                auto_mode_q;
  logic         [ 7:0] period_m1_q;
  logic         [15:0] reg_timeout_q;
  logic         [15:0] clk_timeout_q;
  logic         [15:0] core_timeout;
  logic                throttle_load;
  logic                throttle_clk;
  logic         [ 7:0] dwell_q;
  throttle_t           current_level;
  telem_cfg_t          telem_d;
  telem_cfg_t          telem_q;
  thermal_cfg_t        thermal_d;
  thermal_cfg_t        thermal_q;
  power_t              leak_l0_q;
  logic         [15:0] coef_t_q;
  logic         [15:0] coef_v_q;
  temp_t               leak_t0_q;
  vcode_t              leak_v0_q;
  window_cfg_t         window_d;
  window_cfg_t         window_q;
  logic                clear_droop_q;
  logic                clear_residency_q;
  logic         [ 1:0] clear_d;

  // ==========================================================================
  // Global configuration
  // ==========================================================================
  // Lock and mode, two bits on a plain enable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q      <= CfgReset.lock;
      auto_mode_q <= CfgReset.auto_mode;
    end else if (wr_en_i && addr_i == RegCtrl) begin
      lock_q      <= lock_q || wdata_i[0];
      auto_mode_q <= wdata_i[1];
    end
  end

  mvp_gated_reg #(
      .WIDTH      ($bits(period_m1_q)),
      .RESET_VALUE(CfgReset.period_m1)
  ) u_period (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (wr_en_i && addr_i == RegPeriod),
      .d_i   (wdata_i[7:0]),
      .q_o   (period_m1_q)
  );

  mvp_gated_reg #(
      .WIDTH      (32),
      .RESET_VALUE({CfgReset.clk_timeout, CfgReset.reg_timeout})
  ) u_dvfs_timeout (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (wr_en_i && addr_i == RegDvfsTimeout),
      .d_i   (wdata_i),
      .q_o   ({clk_timeout_q, reg_timeout_q})
  );

  // VREG_TIMEOUT belongs to per-core rails
  if (CORE_RAIL_EN) begin : g_core_timeout
    mvp_gated_reg #(
        .WIDTH      ($bits(core_timeout)),
        .RESET_VALUE(CfgReset.core_timeout)
    ) u_core_timeout (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (wr_en_i && addr_i == RegVregTimeout),
        .d_i   (wdata_i[15:0]),
        .q_o   (core_timeout)
    );
  end else begin : g_no_core_timeout
    assign core_timeout = '0;
  end

  // THROTTLE_CFG gates DWELL and CURRENT_LEVEL together, and CURRENT_LEVEL
  // is built only with the current limit
  assign throttle_load = wr_en_i && addr_i == RegThrottleCfg;

  mvp_clock_gate u_throttle_gate (
      .clk_i    (clk_i),
      .en_i     (throttle_load),
      .test_en_i(1'b0),
      .clk_o    (throttle_clk)
  );

  always_ff @(posedge throttle_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      dwell_q <= CfgReset.dwell;
    end else begin
      dwell_q <= wdata_i[7:0];
    end
  end

  // CURRENT_LEVEL belongs to the current limit and reads zero without it
  if (CURRENT_LIMIT_EN) begin : g_current_level
    throttle_t current_level_q;

    always_ff @(posedge throttle_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        current_level_q <= CfgReset.current_level;
      end else begin
        current_level_q <= wdata_i[10:8];
      end
    end

    assign current_level = current_level_q;
  end else begin : g_no_current_level
    assign current_level = '0;
  end

  assign telem_d = '{
          first_beat_timeout: wdata_i[5:0],
          stall_limit: wdata_i[13:8],
          temp_filter_shift: wdata_i[18:16]
      };

  mvp_gated_reg #(
      .WIDTH      ($bits(telem_cfg_t)),
      .RESET_VALUE(CfgReset.telem)
  ) u_telem (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (wr_en_i && addr_i == RegTelemCfg),
      .d_i   (telem_d),
      .q_o   (telem_q)
  );

  assign thermal_d = '{
          hot: wdata_i[7:0],
          critical: wdata_i[15:8],
          hot_throttle: wdata_i[18:16],
          hot_hyst: wdata_i[27:24]
      };

  mvp_gated_reg #(
      .WIDTH      ($bits(thermal_cfg_t)),
      .RESET_VALUE(CfgReset.thermal)
  ) u_thermal (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (wr_en_i && addr_i == RegThermalCfg),
      .d_i   (thermal_d),
      .q_o   (thermal_q)
  );

  mvp_gated_reg #(
      .WIDTH      (PowerW),
      .RESET_VALUE(CfgReset.leak.l0)
  ) u_leak_l0 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (wr_en_i && addr_i == RegLeakL0),
      .d_i   (power_t'(wdata_i)),
      .q_o   (leak_l0_q)
  );

  mvp_gated_reg #(
      .WIDTH      (32),
      .RESET_VALUE({CfgReset.leak.coef_v, CfgReset.leak.coef_t})
  ) u_leak_coef (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (wr_en_i && addr_i == RegLeakCoef),
      .d_i   (wdata_i),
      .q_o   ({coef_v_q, coef_t_q})
  );

  mvp_gated_reg #(
      .WIDTH      (VcodeW + TempW),
      .RESET_VALUE({CfgReset.leak.v0, CfgReset.leak.t0})
  ) u_leak_ref (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (wr_en_i && addr_i == RegLeakRef),
      .d_i   (wdata_i[15:0]),
      .q_o   ({leak_v0_q, leak_t0_q})
  );

  assign window_d = '{
          short_shift: wdata_i[4:0],
          long_shift: wdata_i[12:8],
          power_scale: wdata_i[31:16]
      };

  mvp_gated_reg #(
      .WIDTH      ($bits(window_cfg_t)),
      .RESET_VALUE(CfgReset.window)
  ) u_window (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (wr_en_i && addr_i == RegWindowCfg),
      .d_i   (window_d),
      .q_o   (window_q)
  );

  // Counter clear pulses, one cycle after the access cycle
  always_comb begin
    clear_d = '0;
    if (wr_en_i && addr_i == RegCounterClear) begin
      clear_d[0] = wdata_i[0];
      clear_d[1] = wdata_i[1] && RESIDENCY_EN;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_droop_q     <= 1'b0;
      clear_residency_q <= 1'b0;
    end else begin
      clear_droop_q     <= clear_d[0];
      clear_residency_q <= clear_d[1];
    end
  end

  assign cfg_o = '{
          lock: lock_q,
          auto_mode: auto_mode_q,
          period_m1: period_m1_q,
          reg_timeout: reg_timeout_q,
          clk_timeout: clk_timeout_q,
          core_timeout: core_timeout,
          dwell: dwell_q,
          current_level: current_level,
          clear_droop_counts: clear_droop_q,
          clear_residency: clear_residency_q,
          telem: telem_q,
          thermal: thermal_q,
          leak: '{
              l0: leak_l0_q,
              coef_t: coef_t_q,
              coef_v: coef_v_q,
              t0: leak_t0_q,
              v0: leak_v0_q
          },
          window: window_q
      };

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // Lock holds until reset
  `MVP_ASSERT(a_lock_holds, lock_q |=> lock_q, clk_i, rst_ni)

  // Accepted writes are at least two cycles apart, so each clear is one cycle
  `MVP_ASSERT(a_clear_pulse,
              clear_droop_q || clear_residency_q |=> !(clear_droop_q || clear_residency_q), clk_i,
              rst_ni)

endmodule
