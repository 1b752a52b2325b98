// ============================================================================
// mvp_regfile_groups.sv : shadow and active copies of the three groups
// ============================================================================

module mvp_regfile_groups
  import mvp_pkg::*;
  import mvp_regfile_pkg::*;
#(
    parameter bit CURRENT_LIMIT_EN = 1'b1,
    parameter bit CORE_RAIL_EN     = 1'b1
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Accepted write in its access cycle, registered address
    input  logic         wr_en_i,
    input  addr_t        addr_i,
    input  logic  [31:0] wdata_i,
    output logic  [31:0] rdata_o,

    input logic       vf_adopt_i,
    input logic       adopt_weights_i,
    input logic       adopt_limits_i,
    // Read only by the assertions
    input group_set_t pending_i,

    output vf_group_t    vf_shadow_o,
    output vf_group_t    vf_active_o,
    output weights_t     weights_o,
    output limit_group_t limits_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam limit_group_t LimitReset = '{
      short_limit: 20'h0C800,
      long_limit: 20'h0AF00,
      thermal_limit: 8'h87,
      peak_current: CURRENT_LIMIT_EN ? 20'h19000 : 20'h0,
      current_hyst: CURRENT_LIMIT_EN ? 20'h00A00 : 20'h0,
      budget_max: 20'h19000,
      short_gain: '{kp: 16'h1F00, ki: 16'h0000},
      long_gain: '{kp: 16'h1F00, ki: 16'h0000},
      thermal_gain: '{kp: 16'h4000, ki: 16'h8000},
      short_margin: 20'h00100,
      long_margin: 20'h00100,
      thermal_margin: 8'h02
  };

  // verilog_format: off
  localparam weight_t WeightReset = weight_t'(1);
  localparam vf_group_t VfReset   = vf_reset_group(CORE_RAIL_EN);
  // verilog_format: on

  // HEADROOM is the top field of the group and of VF_CFG, and it has no
  // register without per-core rails
  // verilog_format: off
  localparam int unsigned VfCfgFullW = 3 * VcodeW + RatioW;
  localparam int unsigned VfCfgW     = VfCfgFullW - (CORE_RAIL_EN ? 0 : VcodeW);
  localparam int unsigned VfGroupW   = $bits(vf_group_t) - (CORE_RAIL_EN ? 0 : VcodeW);
  // verilog_format: on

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

  function automatic int unsigned limit_width(word_idx_t index);
    unique case (index)
      LimThermalLimit[5:2], LimThermalMargin[5:2]:              return TempW;
      LimPeakCurrent[5:2], LimCurrentHyst[5:2]:                 return CurrentW;
      LimShortGain[5:2], LimLongGain[5:2], LimThermalGain[5:2]: return 32;
      default:                                                  return PowerW;
    endcase
  endfunction

  function automatic limit_group_t limit_group(limit_words_t words);
    limit_group_t group;
    group.short_limit    = power_t'(words[LimShortLimit[5:2]]);
    group.long_limit     = power_t'(words[LimLongLimit[5:2]]);
    group.thermal_limit  = temp_t'(words[LimThermalLimit[5:2]]);
    group.peak_current   = current_t'(words[LimPeakCurrent[5:2]]);
    group.current_hyst   = current_t'(words[LimCurrentHyst[5:2]]);
    group.budget_max     = power_t'(words[LimBudgetMax[5:2]]);
    group.short_gain     = words[LimShortGain[5:2]];
    group.long_gain      = words[LimLongGain[5:2]];
    group.thermal_gain   = words[LimThermalGain[5:2]];
    group.short_margin   = power_t'(words[LimShortMargin[5:2]]);
    group.long_margin    = power_t'(words[LimLongMargin[5:2]]);
    group.thermal_margin = temp_t'(words[LimThermalMargin[5:2]]);
    return group;
  endfunction

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic         [ VfWords-1:0][31:0] vf_shadow_words;
  logic         [  VfCfgW-1:0]       vf_cfg_q;
  vcode_t                            vf_headroom;
  vcode_t                            vf_guard;
  vcode_t                            vf_vmax;
  ratio_t                            vf_ratio_min;
  vf_group_t                         vf_shadow;
  logic         [VfGroupW-1:0]       vf_active_bits;
  vf_group_t                         vf_active_q;
  weights_t                          weight_shadow;
  weights_t                          weight_active_q;
  limit_words_t                      limit_shadow_words;
  limit_group_t                      limit_shadow;
  limit_group_t                      limit_active_q;

  word_idx_t                         word_idx;
  weight_idx_t                       weight_idx;
  logic                              in_limit_shadow;
  logic                              in_limit_active;
  logic                              in_vf_shadow;
  logic                              in_vf_active;
  logic                              in_weight_shadow;
  logic                              in_weight_active;

  // ==========================================================================
  // V/F group
  // ==========================================================================
  for (genvar word = 0; word < VfWords; word++) begin : g_vf_shadow
    mvp_gated_reg #(
        .WIDTH      (32),
        .RESET_VALUE(VfReset.codes[4*word+:4])
    ) u_word (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (wr_en_i && addr_i == addr_t'(RegVfShadow + addr_t'(4 * word))),
        .d_i   (wdata_i),
        .q_o   (vf_shadow_words[word])
    );
  end

  // Truncation to VfCfgW drops HEADROOM without per-core rails
  mvp_gated_reg #(
      .WIDTH      (VfCfgW),
      .RESET_VALUE(VfCfgW'({VfReset.headroom, VfReset.guard, VfReset.vmax, VfReset.ratio_min}))
  ) u_vf_cfg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (wr_en_i && addr_i == RegVfCfgShadow),
      .d_i   (VfCfgW'({wdata_i[31:24], wdata_i[7:0], wdata_i[15:8], wdata_i[21:16]})),
      .q_o   (vf_cfg_q)
  );

  assign {vf_headroom, vf_guard, vf_vmax, vf_ratio_min} = VfCfgFullW'(vf_cfg_q);

  assign vf_shadow = '{
          headroom: vf_headroom,
          codes: vf_table_t'(vf_shadow_words),
          guard: vf_guard,
          vmax: vf_vmax,
          ratio_min: vf_ratio_min
      };

  mvp_gated_reg #(
      .WIDTH      (VfGroupW),
      .RESET_VALUE(VfGroupW'(VfReset))
  ) u_vf_active (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (vf_adopt_i),
      .d_i   (VfGroupW'(vf_shadow)),
      .q_o   (vf_active_bits)
  );

  assign vf_active_q = vf_group_t'(vf_active_bits);

  assign vf_shadow_o = vf_shadow;
  assign vf_active_o = vf_active_q;

  // ==========================================================================
  // Event weights
  // ==========================================================================
  for (genvar event_idx = 0; event_idx < NumEvents; event_idx++) begin : g_weight_shadow
    mvp_gated_reg #(
        .WIDTH      (WeightW),
        .RESET_VALUE(WeightReset)
    ) u_weight (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (wr_en_i && addr_i == addr_t'(RegWeightShadow + addr_t'(4 * event_idx))),
        .d_i   (weight_t'(wdata_i)),
        .q_o   (weight_shadow[event_idx])
    );
  end

  mvp_gated_reg #(
      .WIDTH      ($bits(weights_t)),
      .RESET_VALUE({NumEvents{WeightReset}})
  ) u_weight_active (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (adopt_weights_i),
      .d_i   (weight_shadow),
      .q_o   (weight_active_q)
  );

  assign weights_o = weight_active_q;

  // ==========================================================================
  // Limit group
  // ==========================================================================
  // Each word holds only its field width. Without the current limit the
  // current words have no register and read zero.
  for (genvar index = 0; index < LimitWords; index++) begin : g_limit_shadow
    localparam int unsigned Width = limit_width(word_idx_t'(index));
    localparam bit Removed = !CURRENT_LIMIT_EN && (index == LimPeakCurrent[5:2] ||
                                                   index == LimCurrentHyst[5:2]);

    if (Removed) begin : g_removed
      assign limit_shadow_words[index] = '0;
    end else begin : g_word
      logic [Width-1:0] word_q;

      mvp_gated_reg #(
          .WIDTH      (Width),
          .RESET_VALUE(Width'(limit_word(LimitReset, word_idx_t'(index))))
      ) u_word (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .en_i  (wr_en_i && addr_i == addr_t'(RegLimitShadow + addr_t'(4 * index))),
          .d_i   (wdata_i[Width-1:0]),
          .q_o   (word_q)
      );

      assign limit_shadow_words[index] = 32'(word_q);
    end
  end

  assign limit_shadow = limit_group(limit_shadow_words);

  mvp_gated_reg #(
      .WIDTH      ($bits(limit_group_t)),
      .RESET_VALUE(LimitReset)
  ) u_limit_active (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (adopt_limits_i),
      .d_i   (limit_shadow),
      .q_o   (limit_active_q)
  );

  assign limits_o = limit_active_q;

  // ==========================================================================
  // Read mux
  // ==========================================================================
  assign word_idx = addr_i[5:2];
  assign weight_idx = addr_i[6:2];

  assign in_limit_shadow = (addr_i[11:6] == RegLimitShadow[11:6]) && (32'(word_idx) < LimitWords);
  assign in_limit_active = (addr_i[11:6] == RegLimitActive[11:6]) && (32'(word_idx) < LimitWords);
  assign in_vf_shadow = (addr_i[11:6] == RegVfShadow[11:6]);
  assign in_vf_active = (addr_i[11:6] == RegVfActive[11:6]);
  assign in_weight_shadow = (addr_i[11:7] == RegWeightShadow[11:7]) &&
                            (32'(weight_idx) < NumEvents);
  assign in_weight_active = (addr_i[11:7] == RegWeightActive[11:7]) &&
                            (32'(weight_idx) < NumEvents);

  // Zero outside the groups
  always_comb begin
    rdata_o = '0;
    if (in_limit_shadow) begin
      rdata_o = limit_shadow_words[word_idx];
    end else if (in_limit_active) begin
      rdata_o = limit_word(limit_active_q, word_idx);
    end else if (in_vf_shadow) begin
      rdata_o = vf_shadow_words[word_idx];
    end else if (in_vf_active) begin
      rdata_o = vf_active_q.codes[4*word_idx+:4];
    end else if (in_weight_shadow) begin
      rdata_o = 32'(weight_shadow[weight_idx]);
    end else if (in_weight_active) begin
      rdata_o = 32'(weight_active_q[weight_idx]);
    end else if (addr_i == RegVfCfgShadow) begin
      rdata_o[7:0]   = vf_shadow.guard;
      rdata_o[15:8]  = vf_shadow.vmax;
      rdata_o[21:16] = vf_shadow.ratio_min;
      rdata_o[31:24] = vf_shadow.headroom;
    end else if (addr_i == RegVfCfgActive) begin
      rdata_o[7:0]   = vf_active_q.guard;
      rdata_o[15:8]  = vf_active_q.vmax;
      rdata_o[21:16] = vf_active_q.ratio_min;
      rdata_o[31:24] = vf_active_q.headroom;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // A pending shadow does not change
  `MVP_ASSERT(a_vf_frozen, pending_i[GroupVf] |=> $stable(vf_shadow), clk_i, rst_ni)
  `MVP_ASSERT(a_weights_frozen, pending_i[GroupWeights] |=> $stable(weight_shadow), clk_i, rst_ni)
  `MVP_ASSERT(a_limits_frozen, pending_i[GroupLimits] |=> $stable(limit_shadow), clk_i, rst_ni)

endmodule
