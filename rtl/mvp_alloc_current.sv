// ============================================================================
// mvp_alloc_current.sv : allocator core current pipeline
// ============================================================================

module mvp_alloc_current
  import mvp_pkg::*;
  import mvp_alloc_pkg::*;
#(
    parameter int unsigned TagW = 8
) (
    input  logic                      clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  vf_table_t                 codes_i,
    input  vcode_t                    guard_i,
    input  logic      [         15:0] power_scale_i,
    input  htab_t     [NumRatios-1:0] htab_i,
    input  logic                      valid_i,
    input  logic      [     TagW-1:0] tag_i,
    input  act_sum_t                  act_sum_i,
    input  power_t                    theta_i,
    input  ratio_t                    ratio_i,
    output logic                      ahead_valid_o,
    output logic      [     TagW-1:0] ahead_tag_o,
    output logic                      valid_o,
    output logic      [     TagW-1:0] tag_o,
    output current_t                  cost_o,
    output logic                      busy_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Local types
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned NormW     = 16;
  localparam int unsigned SumShiftW = 5;
  localparam int unsigned ThetaW    = 3;
  localparam int unsigned VoltW     = VcodeW + 1;
  localparam int unsigned VoltRatioW = VoltW + RatioW;
  localparam int unsigned ProductW  = 2 * NormW;
  localparam int unsigned DynW      = ProductW + 5;
  localparam int unsigned PartW     = CurrentW + 1;
  localparam int unsigned Stages     = 6;
  localparam int unsigned DynShift  = 23;
  // verilog_format: on

  // verilog_format: off
  typedef logic [NormW-1:0]      norm_t;
  typedef logic [SumShiftW-1:0]  sum_shift_t;
  typedef logic [ThetaW-1:0]     theta_shift_t;
  typedef logic [VoltW-1:0]      volt_t;
  typedef logic [VoltRatioW-1:0] volt_ratio_t;
  typedef logic [ProductW-1:0]   product_t;
  typedef logic [DynW-1:0]       dyn_t;
  typedef logic [PartW-1:0]      part_t;
  typedef logic [TagW-1:0]       tag_t;
  // verilog_format: on

  // Shift that brings a value into 16 bits
  function automatic sum_shift_t sum_norm_shift(input act_sum_t sum);
    sum_shift_t shift;
    shift = '0;
    for (int b = NormW; b < ActSumW; b++) begin
      if (sum[b]) begin
        shift = sum_shift_t'(b - NormW + 1);
      end
    end
    return shift;
  endfunction

  function automatic theta_shift_t theta_norm_shift(input power_t theta);
    theta_shift_t shift;
    shift = '0;
    for (int b = NormW; b < PowerW; b++) begin
      if (theta[b]) begin
        shift = theta_shift_t'(b - NormW + 1);
      end
    end
    return shift;
  endfunction

  // ==========================================================================
  // Pipeline
  // ==========================================================================
  // Operands, then the code times the ratio beside the leakage product, then
  // the scaled factor, then the activity product, then the dynamic current,
  // then the saturated sum. The cost leaves from a register because the
  // freed-budget update that takes it is already near the clock period.
  logic         [  Stages-1:0] valid_q;
  tag_t         [  Stages-1:0] tag_q;
  logic         [  Stages-1:0] zero_q;

  norm_t                       sum_norm_q;
  sum_shift_t   [         3:0] sum_shift_q;
  norm_t                       theta_norm_q;
  theta_shift_t [         1:0] theta_shift_q;
  volt_t                       volt_q;
  ratio_t                      ratio_q;
  htab_t                       htab_q;

  volt_ratio_t                 volt_ratio_q;
  product_t                    leak_product_q;
  norm_t        [         1:0] sum_norm_delay_q;
  norm_t                       factor_q;
  part_t        [         2:0] leak_q;
  product_t                    dyn_product_q;
  part_t                       dyn_q;
  current_t                    cost_q;
  logic                        pipe_clk;

  sum_shift_t                  sum_shift;
  theta_shift_t                theta_shift;
  logic         [        31:0] scaled_factor;
  logic         [ProductW+3:0] leak_shifted;
  dyn_t                        dyn_times;
  dyn_t                        dyn_current;
  logic         [     PartW:0] cost_sum;

  assign sum_shift = sum_norm_shift(act_sum_i);
  assign theta_shift = theta_norm_shift(theta_i);
  assign scaled_factor = (32'(power_scale_i) * 32'(volt_ratio_q)) >> 8;
  assign leak_shifted = ((ProductW + 4)'(leak_product_q) << theta_shift_q[1]) >> HtabFracW;
  assign dyn_times     = (dyn_t'(dyn_product_q) << 4) + (dyn_t'(dyn_product_q) << 3)
      + dyn_t'(dyn_product_q);
  assign dyn_current = dyn_times >> (DynShift - 32'(sum_shift_q[3]));
  assign cost_sum = (PartW + 1)'(dyn_q) + (PartW + 1)'(leak_q[2]);

  mvp_clock_gate u_pipe_gate (
      .clk_i    (clk_i),
      .en_i     (valid_i || (|valid_q)),
      .test_en_i(1'b0),
      .clk_o    (pipe_clk)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge pipe_clk) begin
    // Operands
    if (valid_i) begin
      tag_q[0]         <= tag_i;
      zero_q[0]        <= (ratio_i == '0);
      sum_norm_q       <= norm_t'(act_sum_i >> sum_shift);
      sum_shift_q[0]   <= sum_shift;
      theta_norm_q     <= norm_t'(theta_i >> theta_shift);
      theta_shift_q[0] <= theta_shift;
      volt_q           <= volt_t'(codes_i[ratio_i]) + volt_t'(guard_i);
      ratio_q          <= ratio_i;
      htab_q           <= htab_i[ratio_i];
    end

    // Code times ratio, and the leakage product
    if (valid_q[0]) begin
      volt_ratio_q        <= volt_ratio_t'(volt_q * ratio_q);
      leak_product_q      <= theta_norm_q * htab_q;
      sum_norm_delay_q[0] <= sum_norm_q;
      sum_shift_q[1]      <= sum_shift_q[0];
      theta_shift_q[1]    <= theta_shift_q[0];
    end

    // Scaled factor and leakage current
    if (valid_q[1]) begin
      factor_q <= (scaled_factor[31:NormW] != '0) ? '1 : norm_t'(scaled_factor);
      leak_q[0]           <= (leak_shifted[ProductW+3:CurrentW] != '0) ? part_t'(1 << CurrentW)
          : part_t'(leak_shifted);
      sum_norm_delay_q[1] <= sum_norm_delay_q[0];
      sum_shift_q[2] <= sum_shift_q[1];
    end

    // Activity product
    if (valid_q[2]) begin
      dyn_product_q  <= sum_norm_delay_q[1] * factor_q;
      leak_q[1]      <= leak_q[0];
      sum_shift_q[3] <= sum_shift_q[2];
    end

    // Dynamic current
    if (valid_q[3]) begin
      dyn_q <= (dyn_current[DynW-1:CurrentW] != '0) ? part_t'(1 << CurrentW) : part_t'(dyn_current);
      leak_q[2] <= leak_q[1];
    end

    // Saturated sum
    if (valid_q[4]) begin
      cost_q <= zero_q[4] ? '0 : ((cost_sum[PartW:CurrentW] != '0) ? '1 : cost_sum[CurrentW-1:0]);
    end

    for (int stage = 1; stage < Stages; stage++) begin
      if (valid_q[stage-1]) begin
        tag_q[stage]  <= tag_q[stage-1];
        zero_q[stage] <= zero_q[stage-1];
      end
    end
  end

  assign ahead_valid_o = valid_q[Stages-2];
  assign ahead_tag_o   = tag_q[Stages-2];
  assign valid_o       = valid_q[Stages-1];
  assign tag_o         = tag_q[Stages-1];
  assign cost_o        = cost_q;
  assign busy_o        = |valid_q;

endmodule
