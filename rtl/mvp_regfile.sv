// ============================================================================
// mvp_regfile.sv : APB4 register file, shadow groups and interrupt
// ============================================================================

module mvp_regfile
  import mvp_pkg::*;
#(
    parameter int unsigned NUM_CORES        = 16,
    parameter bit          CURRENT_LIMIT_EN = 1'b1,
    parameter bit          RESIDENCY_EN     = 1'b1
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // APB4 slave
    input  logic         apb_psel_i,
    input  logic         apb_penable_i,
    input  logic         apb_pwrite_i,
    input  addr_t        apb_paddr_i,
    input  logic  [31:0] apb_pwdata_i,
    input  logic  [ 3:0] apb_pstrb_i,
    output logic  [31:0] apb_prdata_o,
    output logic         apb_pready_o,
    output logic         apb_pslverr_o,

    // Timebase
    input logic        boundary_i,
    input logic [ 7:0] period_index_i,
    input logic [15:0] interval_count_i,

    // Configuration
    output pcu_cfg_t                     cfg_o,
    output core_cfg_t    [NUM_CORES-1:0] core_cfg_o,
    output vf_group_t                    vf_shadow_o,
    output vf_group_t                    vf_active_o,
    output logic                         vf_pending_o,
    input  logic                         vf_adopt_i,
    output weights_t                     weights_o,
    output limit_group_t                 limits_o,

    // Status
    input  status_t                          status_set_i,
    output status_t                          status_o,
    input  sensor_flags_t    [NUM_CORES-1:0] sensor_flags_set_i,
    input  sensor_status_t   [NUM_CORES-1:0] sensor_status_i,
    input  core_dvfs_t       [NUM_CORES-1:0] core_dvfs_i,
    input  rail_dvfs_t                       rail_dvfs_i,
    input  throttle_status_t [NUM_CORES-1:0] throttle_status_i,
    input  arb_counters_t    [NUM_CORES-1:0] counters_i,
    input  core_thermal_t    [NUM_CORES-1:0] core_thermal_i,
    input  snap_status_t     [NUM_CORES-1:0] snap_status_i,
    input  core_result_t     [NUM_CORES-1:0] core_result_i,
    input  ratio_t           [NUM_CORES-1:0] alloc_ratio_i,
    input  pkg_result_t                      pkg_result_i,

    output logic irq_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Types and constants
  // ==========================================================================
  typedef enum logic [2:0] {
    AccNone,
    AccRo,
    AccRw,
    AccW1c,
    AccW1s,
    AccWo
  } access_e;

  typedef struct packed {
    access_e access;
    logic    removed;
    logic    shadow;
    group_e  group;
  } decode_t;

  localparam int unsigned NumGroups = 3;
  localparam int unsigned WordIdxW = 4;
  localparam int unsigned WeightIdxW = 5;

  typedef logic [NumGroups-1:0] group_set_t;
  typedef logic [WordIdxW-1:0] word_idx_t;
  typedef logic [WeightIdxW-1:0] weight_idx_t;

  // STATUS and IRQ_EN bits present in this build
  localparam status_t StatusMask = CURRENT_LIMIT_EN ? '1 : ~(status_t'(1) << StCurrent);

  localparam pcu_cfg_t CfgReset = '{
      lock: 1'b0,
      auto_mode: 1'b0,
      period_m1: 8'h07,
      reg_timeout: 16'h2000,
      clk_timeout: 16'h0400,
      dwell: 8'h10,
      clear_droop_counts: 1'b0,
      clear_residency: 1'b0,
      telem: '{first_beat_timeout: 6'h30, stall_limit: 6'h08, temp_filter_shift: 3'd2},
      thermal: '{hot: 8'h8C, critical: 8'h9B, hot_throttle: 3'd4},
      leak: '{l0: 20'h00200, coef_t: 16'h0000, coef_v: 16'h0000, t0: 8'h41, v0: 8'hB4},
      window: '{short_shift: 5'h08, long_shift: 5'h0E, power_scale: 16'h0100}
  };

  localparam limit_group_t LimitReset = '{
      short_limit: 20'h0C800,
      long_limit: 20'h0AF00,
      thermal_limit: 8'h87,
      peak_current: CURRENT_LIMIT_EN ? 20'h19000 : 20'h0,
      current_hyst: CURRENT_LIMIT_EN ? 20'h00A00 : 20'h0,
      budget_max: 20'h19000,
      short_gain: '{kp: 16'h001F, ki: 16'h0000},
      long_gain: '{kp: 16'h001F, ki: 16'h0000},
      thermal_gain: '{kp: 16'h0100, ki: 16'h0000},
      short_margin: 20'h00100,
      long_margin: 20'h00100,
      thermal_margin: 8'h02
  };

  localparam weight_t WeightReset = weight_t'(1);

  // Commit check: non-decreasing table and headroom of the minimum ratio
  function automatic logic vf_group_ok(vf_group_t group);
    logic ok;
    logic [VcodeW:0] need;
    ok = 1'b1;
    for (int r = 0; r < NumRatios - 1; r++) begin
      if (group.codes[r+1] < group.codes[r]) begin
        ok = 1'b0;
      end
    end
    need = {1'b0, group.codes[group.ratio_min]} + {1'b0, group.guard};
    if (need > {1'b0, group.vmax}) begin
      ok = 1'b0;
    end
    // The resynchronization after reset raises the rail to the reset VMAX
    // before any ratio moves, so no group may allow a higher rail
    if (group.vmax > VmaxReset) begin
      ok = 1'b0;
    end
    return ok;
  endfunction

  localparam vf_group_t VfReset = vf_reset_group();
  localparam logic VfResetOk = vf_group_ok(VfReset);

  // Limit group word of a word index
  function automatic logic [31:0] limit_word(limit_group_t group, word_idx_t index);
    logic [31:0] word;
    word = '0;
    unique case (index)
      LimShortLimit[5:2]:    word = 32'(group.short_limit);
      LimLongLimit[5:2]:     word = 32'(group.long_limit);
      LimThermalLimit[5:2]:  word = 32'(group.thermal_limit);
      LimPeakCurrent[5:2]:   word = 32'(group.peak_current);
      LimCurrentHyst[5:2]:   word = 32'(group.current_hyst);
      LimBudgetMax[5:2]:     word = 32'(group.budget_max);
      LimShortGain[5:2]:     word = group.short_gain;
      LimLongGain[5:2]:      word = group.long_gain;
      LimThermalGain[5:2]:   word = group.thermal_gain;
      LimShortMargin[5:2]:   word = 32'(group.short_margin);
      LimLongMargin[5:2]:    word = 32'(group.long_margin);
      LimThermalMargin[5:2]: word = 32'(group.thermal_margin);
      default:               word = '0;
    endcase
    return word;
  endfunction

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic                               apb_live_q;
  logic                               read_wait_q;
  logic         [         31:0]       rdata_q;
  logic                               rerr_q;

  logic                               access;
  logic                               wr_access;
  logic                               rd_first;
  decode_t                            dec;
  logic                               wr_err;
  logic                               wr_ok;
  logic         [         31:0]       rdata;
  logic         [         31:0]       rdata_raw;

  logic         [ CoreIdxW-1:0]       core_sel;
  addr_t                              core_offset;
  logic                               core_mapped;
  logic         [NUM_CORES-1:0]       core_wr;
  logic         [NUM_CORES-1:0][31:0] core_rdata;
  logic         [         31:0]       core_word;

  word_idx_t                          word_idx;
  weight_idx_t                        weight_idx;
  logic                               in_limit_shadow;
  logic                               in_limit_active;
  logic                               in_vf_shadow;
  logic                               in_vf_active;
  logic                               in_weight_shadow;
  logic                               in_weight_active;

  pcu_cfg_t                           cfg_q;
  logic         [          1:0]       clear_d;
  logic                               clear_we;
  status_t                            status_q;
  status_t                            status_d;
  logic                               status_en;
  status_t                            irq_en_q;
  logic                               irq_q;
  logic         [         31:0]       energy_hi_q;

  group_set_t                         pending_q;
  group_set_t                         pending_d;
  group_set_t                         commit_set;
  logic                               commit_we;
  logic                               vf_refuse;
  logic                               adopt_weights;
  logic                               adopt_limits;
  logic                               vf_recheck_q;
  logic                               vf_ok_q;

  vf_group_t                          vf_shadow_q;
  vf_group_t                          vf_active_q;
  weights_t                           weight_shadow_q;
  weights_t                           weight_active_q;
  limit_group_t                       limit_shadow_q;
  limit_group_t                       limit_active_q;

  // ==========================================================================
  // APB handshake
  // ==========================================================================
  // Writes complete in the first access cycle; reads take one wait state for
  // the registered read mux
  assign access    = apb_psel_i && apb_penable_i && apb_live_q;
  assign wr_access = access && apb_pwrite_i;
  assign rd_first  = access && !apb_pwrite_i && !read_wait_q;
  assign wr_ok     = wr_access && !wr_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_live_q  <= '0;
      read_wait_q <= '0;
    end else begin
      apb_live_q  <= 1'b1;
      read_wait_q <= rd_first;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      rerr_q  <= '0;
    end else if (rd_first) begin
      rdata_q <= rdata;
      rerr_q  <= (dec.access == AccNone);
    end
  end

  assign apb_pready_o = access && (apb_pwrite_i || read_wait_q);
  assign apb_pslverr_o = apb_pwrite_i ? wr_access && wr_err : access && read_wait_q && rerr_q;
  assign apb_prdata_o = rdata_q;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  assign core_sel = apb_paddr_i[10:7];
  assign core_offset = {5'b0, apb_paddr_i[6:0]};
  assign core_mapped = apb_paddr_i[11] && (32'(core_sel) < NUM_CORES);
  assign word_idx = apb_paddr_i[5:2];
  assign weight_idx = apb_paddr_i[6:2];

  assign in_limit_shadow  = (apb_paddr_i[11:6] == RegLimitShadow[11:6]) && (32'(word_idx) < LimitWords);
  assign in_limit_active  = (apb_paddr_i[11:6] == RegLimitActive[11:6]) && (32'(word_idx) < LimitWords);
  assign in_vf_shadow = (apb_paddr_i[11:6] == RegVfShadow[11:6]);
  assign in_vf_active = (apb_paddr_i[11:6] == RegVfActive[11:6]);
  assign in_weight_shadow = (apb_paddr_i[11:7] == RegWeightShadow[11:7]) && (32'(weight_idx) < NumEvents);
  assign in_weight_active = (apb_paddr_i[11:7] == RegWeightActive[11:7]) && (32'(weight_idx) < NumEvents);

  always_comb begin
    dec = '{access : AccNone, removed: 1'b0, shadow: 1'b0, group: GroupVf};
    if (apb_paddr_i[1:0] != 2'b00) begin
      dec.access = AccNone;
    end else if (apb_paddr_i[11]) begin
      if (core_mapped) begin
        unique case (core_offset)
          CoreDroopCfg, CoreDroopCal, CoreReq: dec.access = AccRw;
          CoreSensorFlags: dec.access = AccW1c;
          CoreSensorStatus, CoreDvfsStatus, CoreThrottleStatus, CoreDroopCount1, CoreDroopCount2,
          CoreTempStatus, CoreSnapStatus, CoreActSumLo, CoreActSumHi, CoreDynPower,
          CoreLeakPower, CoreAllocStatus:
          dec.access = AccRo;
          CoreResDroop, CoreResThermal, CoreResCap: begin
            dec.access  = AccRo;
            dec.removed = !RESIDENCY_EN;
          end
          CoreResCurrent: begin
            dec.access  = AccRo;
            dec.removed = !(RESIDENCY_EN && CURRENT_LIMIT_EN);
          end
          default: dec.access = AccNone;
        endcase
      end
    end else if (in_limit_shadow || in_limit_active) begin
      dec.access = in_limit_shadow ? AccRw : AccRo;
      dec.shadow = in_limit_shadow;
      dec.group = GroupLimits;
      dec.removed = !CURRENT_LIMIT_EN && (word_idx == LimPeakCurrent[5:2] ||
                                          word_idx == LimCurrentHyst[5:2]);
    end else if (in_vf_shadow || apb_paddr_i == RegVfCfgShadow) begin
      dec.access = AccRw;
      dec.shadow = 1'b1;
      dec.group  = GroupVf;
    end else if (in_vf_active || apb_paddr_i == RegVfCfgActive) begin
      dec.access = AccRo;
    end else if (in_weight_shadow) begin
      dec.access = AccRw;
      dec.shadow = 1'b1;
      dec.group  = GroupWeights;
    end else if (in_weight_active) begin
      dec.access = AccRo;
    end else begin
      unique case (apb_paddr_i)
        RegCtrl, RegPeriod, RegIrqEn, RegDvfsTimeout, RegThrottleCfg, RegTelemCfg, RegThermalCfg,
        RegLeakL0, RegLeakCoef, RegLeakRef, RegWindowCfg:
        dec.access = AccRw;
        RegCommit: dec.access = AccW1s;
        RegStatus: dec.access = AccW1c;
        RegCounterClear: dec.access = AccWo;
        RegId, RegTime, RegRailStatus, RegPkgPower, RegShortAvg, RegLongAvg, RegEnergyLo,
        RegEnergyHi, RegBudget, RegGrantedSum, RegMinFeasible, RegCapStatus, RegMaxTemp:
        dec.access = AccRo;
        RegPkgCurrent: begin
          dec.access  = AccRo;
          dec.removed = !CURRENT_LIMIT_EN;
        end
        default: dec.access = AccNone;
      endcase
    end
  end

  // Removed registers accept any full-word write; partial strobes still fail
  always_comb begin
    wr_err = 1'b0;
    if (dec.access == AccNone || apb_pstrb_i != 4'hF) begin
      wr_err = 1'b1;
    end else if (!dec.removed) begin
      if (dec.access == AccRo) begin
        wr_err = 1'b1;
      end else if (cfg_q.lock && (dec.access == AccRw || dec.access == AccW1s)) begin
        wr_err = 1'b1;
      end else if (dec.shadow && pending_q[dec.group]) begin
        wr_err = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Global configuration
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CfgReset;
    end else begin
      if (wr_ok && apb_paddr_i == RegCtrl) begin
        cfg_q.lock      <= cfg_q.lock || apb_pwdata_i[0];
        cfg_q.auto_mode <= apb_pwdata_i[1];
      end
      if (wr_ok && apb_paddr_i == RegPeriod) begin
        cfg_q.period_m1 <= apb_pwdata_i[7:0];
      end
      if (wr_ok && apb_paddr_i == RegDvfsTimeout) begin
        cfg_q.reg_timeout <= apb_pwdata_i[15:0];
        cfg_q.clk_timeout <= apb_pwdata_i[31:16];
      end
      if (wr_ok && apb_paddr_i == RegThrottleCfg) begin
        cfg_q.dwell <= apb_pwdata_i[7:0];
      end
      if (wr_ok && apb_paddr_i == RegTelemCfg) begin
        cfg_q.telem.first_beat_timeout <= apb_pwdata_i[5:0];
        cfg_q.telem.stall_limit        <= apb_pwdata_i[13:8];
        cfg_q.telem.temp_filter_shift  <= apb_pwdata_i[18:16];
      end
      if (wr_ok && apb_paddr_i == RegThermalCfg) begin
        cfg_q.thermal.hot          <= apb_pwdata_i[7:0];
        cfg_q.thermal.critical     <= apb_pwdata_i[15:8];
        cfg_q.thermal.hot_throttle <= apb_pwdata_i[18:16];
      end
      if (wr_ok && apb_paddr_i == RegLeakL0) begin
        cfg_q.leak.l0 <= power_t'(apb_pwdata_i);
      end
      if (wr_ok && apb_paddr_i == RegLeakCoef) begin
        cfg_q.leak.coef_t <= apb_pwdata_i[15:0];
        cfg_q.leak.coef_v <= apb_pwdata_i[31:16];
      end
      if (wr_ok && apb_paddr_i == RegLeakRef) begin
        cfg_q.leak.t0 <= apb_pwdata_i[7:0];
        cfg_q.leak.v0 <= apb_pwdata_i[15:8];
      end
      if (wr_ok && apb_paddr_i == RegWindowCfg) begin
        cfg_q.window.short_shift <= apb_pwdata_i[4:0];
        cfg_q.window.long_shift  <= apb_pwdata_i[12:8];
        cfg_q.window.power_scale <= apb_pwdata_i[31:16];
      end
      if (clear_we) begin
        cfg_q.clear_droop_counts <= clear_d[0];
        cfg_q.clear_residency    <= clear_d[1];
      end
    end
  end

  // Counter clear pulses, one cycle after the access cycle
  always_comb begin
    clear_d = '0;
    if (wr_ok && apb_paddr_i == RegCounterClear) begin
      clear_d[0] = apb_pwdata_i[0];
      clear_d[1] = apb_pwdata_i[1] && RESIDENCY_EN;
    end
  end

  assign clear_we = (|clear_d) || cfg_q.clear_droop_counts || cfg_q.clear_residency;
  assign cfg_o    = cfg_q;

  // ==========================================================================
  // Status, interrupt enables and interrupt
  // ==========================================================================
  assign commit_we  = wr_ok && apb_paddr_i == RegCommit;
  assign commit_set = commit_we ? group_set_t'(apb_pwdata_i) & ~pending_q : '0;
  assign vf_refuse  = commit_set[GroupVf] && !vf_ok_q;

  always_comb begin
    status_d = status_q;
    if (wr_ok && apb_paddr_i == RegStatus) begin
      status_d = status_q & ~status_t'(apb_pwdata_i);
    end
    status_d[StVfTableErr] = status_d[StVfTableErr] || vf_refuse;
    status_d = (status_d | status_set_i) & StatusMask;
  end

  assign status_en = (wr_ok && apb_paddr_i == RegStatus) || vf_refuse || (|status_set_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else if (status_en) begin
      status_q <= status_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_en_q <= '0;
    end else if (wr_ok && apb_paddr_i == RegIrqEn) begin
      irq_en_q <= status_t'(apb_pwdata_i) & StatusMask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(status_q & irq_en_q);
    end
  end

  assign status_o = status_q;
  assign irq_o    = irq_q;

  // Energy high half, captured by a read of the low half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_hi_q <= '0;
    end else if (rd_first && apb_paddr_i == RegEnergyLo) begin
      energy_hi_q <= pkg_result_i.energy[63:32];
    end
  end

  // ==========================================================================
  // Commit and adoption
  // ==========================================================================
  // A commit in a boundary cycle sets pending only at the end of that cycle,
  // so adoption waits for the next boundary
  assign adopt_weights = boundary_i && pending_q[GroupWeights];
  assign adopt_limits  = boundary_i && pending_q[GroupLimits];

  always_comb begin
    pending_d = pending_q | commit_set;
    pending_d[GroupVf] = vf_adopt_i ? 1'b0 : pending_q[GroupVf] || (commit_set[GroupVf] && vf_ok_q);
    if (adopt_weights) begin
      pending_d[GroupWeights] = 1'b0;
    end
    if (adopt_limits) begin
      pending_d[GroupLimits] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (commit_we || vf_adopt_i || adopt_weights || adopt_limits) begin
      pending_q <= pending_d;
    end
  end

  assign vf_pending_o = pending_q[GroupVf];

  // The table check runs one cycle after each V/F shadow write. The next
  // commit write is at least two cycles later, so the registered result is
  // always current when it is used.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vf_recheck_q <= '0;
    end else begin
      vf_recheck_q <= wr_ok && dec.shadow && dec.group == GroupVf;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vf_ok_q <= VfResetOk;
    end else if (vf_recheck_q) begin
      vf_ok_q <= vf_group_ok(vf_shadow_q);
    end
  end

  // ==========================================================================
  // V/F group
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vf_shadow_q <= VfReset;
    end else begin
      for (int word = 0; word < VfWords; word++) begin
        if (wr_ok && in_vf_shadow && 32'(word_idx) == word) begin
          vf_shadow_q.codes[4*word+:4] <= apb_pwdata_i;
        end
      end
      if (wr_ok && apb_paddr_i == RegVfCfgShadow) begin
        vf_shadow_q.guard     <= apb_pwdata_i[7:0];
        vf_shadow_q.vmax      <= apb_pwdata_i[15:8];
        vf_shadow_q.ratio_min <= apb_pwdata_i[21:16];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vf_active_q <= VfReset;
    end else if (vf_adopt_i) begin
      vf_active_q <= vf_shadow_q;
    end
  end

  assign vf_shadow_o = vf_shadow_q;
  assign vf_active_o = vf_active_q;

  // ==========================================================================
  // Event weights
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_shadow_q <= {NumEvents{WeightReset}};
    end else begin
      for (int event_idx = 0; event_idx < NumEvents; event_idx++) begin
        if (wr_ok && in_weight_shadow && 32'(weight_idx) == event_idx) begin
          weight_shadow_q[event_idx] <= weight_t'(apb_pwdata_i);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_active_q <= {NumEvents{WeightReset}};
    end else if (adopt_weights) begin
      weight_active_q <= weight_shadow_q;
    end
  end

  assign weights_o = weight_active_q;

  // ==========================================================================
  // Limit group
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_shadow_q <= LimitReset;
    end else if (wr_ok && in_limit_shadow) begin
      unique case (word_idx)
        LimShortLimit[5:2]: limit_shadow_q.short_limit <= power_t'(apb_pwdata_i);
        LimLongLimit[5:2]: limit_shadow_q.long_limit <= power_t'(apb_pwdata_i);
        LimThermalLimit[5:2]: limit_shadow_q.thermal_limit <= temp_t'(apb_pwdata_i);
        // Without the current limit these fields load their zero reset
        // value, so synthesis folds them to constants
        LimPeakCurrent[5:2]:
        limit_shadow_q.peak_current <= CURRENT_LIMIT_EN ? current_t'(apb_pwdata_i) : '0;
        LimCurrentHyst[5:2]:
        limit_shadow_q.current_hyst <= CURRENT_LIMIT_EN ? current_t'(apb_pwdata_i) : '0;
        LimBudgetMax[5:2]: limit_shadow_q.budget_max <= power_t'(apb_pwdata_i);
        LimShortGain[5:2]: limit_shadow_q.short_gain <= apb_pwdata_i;
        LimLongGain[5:2]: limit_shadow_q.long_gain <= apb_pwdata_i;
        LimThermalGain[5:2]: limit_shadow_q.thermal_gain <= apb_pwdata_i;
        LimShortMargin[5:2]: limit_shadow_q.short_margin <= power_t'(apb_pwdata_i);
        LimLongMargin[5:2]: limit_shadow_q.long_margin <= power_t'(apb_pwdata_i);
        LimThermalMargin[5:2]: limit_shadow_q.thermal_margin <= temp_t'(apb_pwdata_i);
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_active_q <= LimitReset;
    end else if (adopt_limits) begin
      limit_active_q <= limit_shadow_q;
    end
  end

  assign limits_o = limit_active_q;

  // ==========================================================================
  // Per-core blocks
  // ==========================================================================
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    assign core_wr[core] = wr_ok && core_mapped && (32'(core_sel) == core);

    mvp_regfile_core #(
        .CURRENT_LIMIT_EN(CURRENT_LIMIT_EN),
        .RESIDENCY_EN    (RESIDENCY_EN)
    ) u_core (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .wr_en_i           (core_wr[core]),
        .offset_i          (core_offset),
        .wdata_i           (apb_pwdata_i),
        .rdata_o           (core_rdata[core]),
        .cfg_o             (core_cfg_o[core]),
        .sensor_flags_set_i(sensor_flags_set_i[core]),
        .sensor_status_i   (sensor_status_i[core]),
        .core_dvfs_i       (core_dvfs_i[core]),
        .throttle_status_i (throttle_status_i[core]),
        .counters_i        (counters_i[core]),
        .core_thermal_i    (core_thermal_i[core]),
        .snap_status_i     (snap_status_i[core]),
        .core_result_i     (core_result_i[core]),
        .alloc_ratio_i     (alloc_ratio_i[core])
    );
  end

  always_comb begin
    core_word = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (32'(core_sel) == core) begin
        core_word = core_rdata[core];
      end
    end
  end

  // ==========================================================================
  // Read mux
  // ==========================================================================
  always_comb begin
    rdata_raw = '0;
    if (apb_paddr_i[11]) begin
      rdata_raw = core_word;
    end else if (in_limit_shadow) begin
      rdata_raw = limit_word(limit_shadow_q, word_idx);
    end else if (in_limit_active) begin
      rdata_raw = limit_word(limit_active_q, word_idx);
    end else if (in_vf_shadow) begin
      rdata_raw = vf_shadow_q.codes[4*word_idx+:4];
    end else if (in_vf_active) begin
      rdata_raw = vf_active_q.codes[4*word_idx+:4];
    end else if (in_weight_shadow) begin
      rdata_raw = 32'(weight_shadow_q[weight_idx]);
    end else if (in_weight_active) begin
      rdata_raw = 32'(weight_active_q[weight_idx]);
    end else begin
      unique case (apb_paddr_i)
        RegId: begin
          rdata_raw[31:16] = IdMagic;
          rdata_raw[15:12] = IdVersion;
          rdata_raw[9]     = RESIDENCY_EN;
          rdata_raw[8]     = CURRENT_LIMIT_EN;
          rdata_raw[4:0]   = 5'(NUM_CORES);
        end
        RegCtrl: begin
          rdata_raw[0] = cfg_q.lock;
          rdata_raw[1] = cfg_q.auto_mode;
        end
        RegCommit:      rdata_raw = 32'(pending_q);
        RegPeriod:      rdata_raw[7:0] = cfg_q.period_m1;
        RegStatus:      rdata_raw = 32'(status_q);
        RegIrqEn:       rdata_raw = 32'(irq_en_q);
        RegTime: begin
          rdata_raw[7:0]   = period_index_i;
          rdata_raw[31:16] = interval_count_i;
        end
        RegDvfsTimeout: rdata_raw = {cfg_q.clk_timeout, cfg_q.reg_timeout};
        RegRailStatus: begin
          rdata_raw[7:0]   = rail_dvfs_i.ack;
          rdata_raw[15:8]  = rail_dvfs_i.req;
          rdata_raw[23:16] = rail_dvfs_i.target;
          rdata_raw[24]    = rail_dvfs_i.pending;
          rdata_raw[25]    = rail_dvfs_i.boot_done;
          rdata_raw[26]    = rail_dvfs_i.adopting;
        end
        RegThrottleCfg: rdata_raw[7:0] = cfg_q.dwell;
        RegTelemCfg: begin
          rdata_raw[5:0]   = cfg_q.telem.first_beat_timeout;
          rdata_raw[13:8]  = cfg_q.telem.stall_limit;
          rdata_raw[18:16] = cfg_q.telem.temp_filter_shift;
        end
        RegThermalCfg: begin
          rdata_raw[7:0]   = cfg_q.thermal.hot;
          rdata_raw[15:8]  = cfg_q.thermal.critical;
          rdata_raw[18:16] = cfg_q.thermal.hot_throttle;
        end
        RegLeakL0:      rdata_raw = 32'(cfg_q.leak.l0);
        RegLeakCoef:    rdata_raw = {cfg_q.leak.coef_v, cfg_q.leak.coef_t};
        RegLeakRef:     rdata_raw[15:0] = {cfg_q.leak.v0, cfg_q.leak.t0};
        RegWindowCfg: begin
          rdata_raw[4:0]   = cfg_q.window.short_shift;
          rdata_raw[12:8]  = cfg_q.window.long_shift;
          rdata_raw[31:16] = cfg_q.window.power_scale;
        end
        RegPkgPower:    rdata_raw = 32'(pkg_result_i.pkg_power);
        RegPkgCurrent:  rdata_raw = 32'(pkg_result_i.pkg_current);
        RegShortAvg:    rdata_raw = 32'(pkg_result_i.short_avg);
        RegLongAvg:     rdata_raw = 32'(pkg_result_i.long_avg);
        RegEnergyLo:    rdata_raw = pkg_result_i.energy[31:0];
        RegEnergyHi:    rdata_raw = energy_hi_q;
        RegBudget:      rdata_raw = 32'(pkg_result_i.budget);
        RegGrantedSum:  rdata_raw = 32'(pkg_result_i.granted_sum);
        RegMinFeasible: rdata_raw = 32'(pkg_result_i.min_feasible);
        RegCapStatus: begin
          rdata_raw[2:0] = pkg_result_i.cap_level;
          rdata_raw[5:4] = pkg_result_i.limiting_loop;
          rdata_raw[8]   = pkg_result_i.current_throttle && CURRENT_LIMIT_EN;
        end
        RegMaxTemp:     rdata_raw = 32'(pkg_result_i.max_temp);
        RegVfCfgShadow: begin
          rdata_raw[7:0]   = vf_shadow_q.guard;
          rdata_raw[15:8]  = vf_shadow_q.vmax;
          rdata_raw[21:16] = vf_shadow_q.ratio_min;
        end
        RegVfCfgActive: begin
          rdata_raw[7:0]   = vf_active_q.guard;
          rdata_raw[15:8]  = vf_active_q.vmax;
          rdata_raw[21:16] = vf_active_q.ratio_min;
        end
        default:        rdata_raw = '0;
      endcase
    end
  end

  // Unmapped, write-only and removed registers read zero
  assign rdata = (dec.access == AccNone || dec.access == AccWo || dec.removed) ? '0 : rdata_raw;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // APB protocol at the inputs
  `MVP_ASSUME(m_enable_needs_select, apb_penable_i |-> apb_psel_i, clk_i, rst_ni)
  `MVP_ASSUME(m_setup_first, access |-> $past(apb_psel_i && !apb_pready_o), clk_i, rst_ni)
  `MVP_ASSUME(m_addr_held, access |-> $stable(apb_paddr_i) && $stable(apb_pwrite_i), clk_i, rst_ni)
  `MVP_ASSUME(m_data_held, access |-> $stable(apb_pwdata_i) && $stable(apb_pstrb_i), clk_i, rst_ni)

  // Ready timing
  `MVP_ASSERT(a_write_no_wait, wr_access |-> apb_pready_o, clk_i, rst_ni)
  `MVP_ASSERT(a_read_one_wait, rd_first |-> !apb_pready_o ##1 apb_pready_o, clk_i, rst_ni)
  `MVP_ASSERT(a_ready_in_access, apb_pready_o |-> apb_psel_i && apb_penable_i, clk_i, rst_ni)
  `MVP_ASSERT(a_error_with_ready, apb_pslverr_o |-> apb_pready_o, clk_i, rst_ni)

  // Pending clears only at a boundary or on adoption
  `MVP_ASSERT(a_weights_held, $fell(pending_q[GroupWeights]) |-> $past(boundary_i), clk_i, rst_ni)
  `MVP_ASSERT(a_limits_held, $fell(pending_q[GroupLimits]) |-> $past(boundary_i), clk_i, rst_ni)
  `MVP_ASSERT(a_vf_held, $fell(pending_q[GroupVf]) |-> $past(vf_adopt_i), clk_i, rst_ni)
  `MVP_ASSERT(a_adopt_when_pending, vf_adopt_i |-> pending_q[GroupVf], clk_i, rst_ni)

  // A pending shadow does not change
  `MVP_ASSERT(a_vf_frozen, pending_q[GroupVf] |=> $stable(vf_shadow_q), clk_i, rst_ni)
  `MVP_ASSERT(a_weights_frozen, pending_q[GroupWeights] |=> $stable(weight_shadow_q), clk_i, rst_ni)
  `MVP_ASSERT(a_limits_frozen, pending_q[GroupLimits] |=> $stable(limit_shadow_q), clk_i, rst_ni)

  // The table check result is current at every commit write
  `MVP_ASSERT(a_vf_check_current, commit_we |-> !vf_recheck_q, clk_i, rst_ni)

  // Lock holds, interrupt follows the enabled status
  `MVP_ASSERT(a_lock_holds, cfg_q.lock |=> cfg_q.lock, clk_i, rst_ni)
  `MVP_ASSERT(a_irq_follows, irq_q == $past(|(status_q & irq_en_q)), clk_i, rst_ni)

endmodule
