// ============================================================================
// mvp_regfile_config.sv : global configuration registers
// ============================================================================

module mvp_regfile_config
  import mvp_pkg::*;
#(
    parameter bit CURRENT_LIMIT_EN = 1'b1,
    parameter bit RESIDENCY_EN     = 1'b1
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
  // Configuration registers behind their own clock gate
  // verilog_format: off
  localparam int unsigned CfgPeriod      = 0;
  localparam int unsigned CfgDvfsTimeout = 1;
  localparam int unsigned CfgThrottle    = 2;
  localparam int unsigned CfgTelem       = 3;
  localparam int unsigned CfgThermal     = 4;
  localparam int unsigned CfgLeakL0      = 5;
  localparam int unsigned CfgLeakCoef    = 6;
  localparam int unsigned CfgLeakRef     = 7;
  localparam int unsigned CfgWindow      = 8;
  localparam int unsigned NumCfgRegs     = 9;
  // verilog_format: on

  localparam pcu_cfg_t CfgReset = '{
      lock: 1'b0,
      auto_mode: 1'b0,
      period_m1: 8'h07,
      reg_timeout: 16'h2000,
      clk_timeout: 16'h0400,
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
  logic         [NumCfgRegs-1:0] cfg_load;
  logic         [NumCfgRegs-1:0] cfg_clk;
  logic                          lock_q;
  logic                          auto_mode_q;
  logic         [           7:0] period_m1_q;
  logic         [          15:0] reg_timeout_q;
  logic         [          15:0] clk_timeout_q;
  logic         [           7:0] dwell_q;
  throttle_t                     current_level;
  telem_cfg_t                    telem_q;
  thermal_cfg_t                  thermal_q;
  power_t                        leak_l0_q;
  logic         [          15:0] coef_t_q;
  logic         [          15:0] coef_v_q;
  temp_t                         leak_t0_q;
  vcode_t                        leak_v0_q;
  window_cfg_t                   window_q;
  logic                          clear_droop_q;
  logic                          clear_residency_q;
  logic         [           1:0] clear_d;

  // ==========================================================================
  // Global configuration
  // ==========================================================================
  assign cfg_load[CfgPeriod]      = wr_en_i && addr_i == RegPeriod;
  assign cfg_load[CfgDvfsTimeout] = wr_en_i && addr_i == RegDvfsTimeout;
  assign cfg_load[CfgThrottle]    = wr_en_i && addr_i == RegThrottleCfg;
  assign cfg_load[CfgTelem]       = wr_en_i && addr_i == RegTelemCfg;
  assign cfg_load[CfgThermal]     = wr_en_i && addr_i == RegThermalCfg;
  assign cfg_load[CfgLeakL0]      = wr_en_i && addr_i == RegLeakL0;
  assign cfg_load[CfgLeakCoef]    = wr_en_i && addr_i == RegLeakCoef;
  assign cfg_load[CfgLeakRef]     = wr_en_i && addr_i == RegLeakRef;
  assign cfg_load[CfgWindow]      = wr_en_i && addr_i == RegWindowCfg;

  for (genvar index = 0; index < NumCfgRegs; index++) begin : g_cfg_gate
    mvp_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (cfg_load[index]),
        .test_en_i(1'b0),
        .clk_o    (cfg_clk[index])
    );
  end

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

  always_ff @(posedge cfg_clk[CfgPeriod] or negedge rst_ni) begin
    if (!rst_ni) begin
      period_m1_q <= CfgReset.period_m1;
    end else begin
      period_m1_q <= wdata_i[7:0];
    end
  end

  always_ff @(posedge cfg_clk[CfgDvfsTimeout] or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_timeout_q <= CfgReset.reg_timeout;
      clk_timeout_q <= CfgReset.clk_timeout;
    end else begin
      reg_timeout_q <= wdata_i[15:0];
      clk_timeout_q <= wdata_i[31:16];
    end
  end

  always_ff @(posedge cfg_clk[CfgThrottle] or negedge rst_ni) begin
    if (!rst_ni) begin
      dwell_q <= CfgReset.dwell;
    end else begin
      dwell_q <= wdata_i[7:0];
    end
  end

  // CURRENT_LEVEL belongs to the current limit and reads zero without it
  if (CURRENT_LIMIT_EN) begin : g_current_level
    throttle_t current_level_q;

    always_ff @(posedge cfg_clk[CfgThrottle] or negedge rst_ni) begin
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

  always_ff @(posedge cfg_clk[CfgTelem] or negedge rst_ni) begin
    if (!rst_ni) begin
      telem_q <= CfgReset.telem;
    end else begin
      telem_q.first_beat_timeout <= wdata_i[5:0];
      telem_q.stall_limit        <= wdata_i[13:8];
      telem_q.temp_filter_shift  <= wdata_i[18:16];
    end
  end

  always_ff @(posedge cfg_clk[CfgThermal] or negedge rst_ni) begin
    if (!rst_ni) begin
      thermal_q <= CfgReset.thermal;
    end else begin
      thermal_q.hot          <= wdata_i[7:0];
      thermal_q.critical     <= wdata_i[15:8];
      thermal_q.hot_throttle <= wdata_i[18:16];
      thermal_q.hot_hyst     <= wdata_i[27:24];
    end
  end

  always_ff @(posedge cfg_clk[CfgLeakL0] or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_l0_q <= CfgReset.leak.l0;
    end else begin
      leak_l0_q <= power_t'(wdata_i);
    end
  end

  always_ff @(posedge cfg_clk[CfgLeakCoef] or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_t_q <= CfgReset.leak.coef_t;
      coef_v_q <= CfgReset.leak.coef_v;
    end else begin
      coef_t_q <= wdata_i[15:0];
      coef_v_q <= wdata_i[31:16];
    end
  end

  always_ff @(posedge cfg_clk[CfgLeakRef] or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_t0_q <= CfgReset.leak.t0;
      leak_v0_q <= CfgReset.leak.v0;
    end else begin
      leak_t0_q <= wdata_i[7:0];
      leak_v0_q <= wdata_i[15:8];
    end
  end

  always_ff @(posedge cfg_clk[CfgWindow] or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= CfgReset.window;
    end else begin
      window_q.short_shift <= wdata_i[4:0];
      window_q.long_shift  <= wdata_i[12:8];
      window_q.power_scale <= wdata_i[31:16];
    end
  end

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
