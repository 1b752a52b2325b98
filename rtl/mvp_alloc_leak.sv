// ============================================================================
// mvp_alloc_leak.sv : leakage reserve scaled to a trial code
// ============================================================================

module mvp_alloc_leak
  import mvp_pkg::*;
#(
    parameter int unsigned LeakSumW = 24
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  load_i,
    input  vcode_t                code_i,
    input  vcode_t                held_code_i,
    input  logic   [        15:0] coef_v_i,
    input  logic   [LeakSumW-1:0] leak_sum_i,
    output logic   [EvalArgW-1:0] arg_o,
    input  logic                  exp_valid_i,
    input  logic   [EvalResW-1:0] exp_i,
    output power_t                reserve_o,
    output logic                  reserve_valid_o
);

  // ==========================================================================
  // Local types
  // ==========================================================================
  localparam int unsigned ExponentW = 25;
  localparam int unsigned LowW = 16;
  localparam int unsigned ProductW = LeakSumW + EvalResW;
  localparam int unsigned WideW = ProductW + PowerW;
  // Shifts beyond these leave zero or saturate whatever the product
  localparam int signed ShiftMin = -ProductW;
  localparam int signed ShiftMax = PowerW;

  typedef logic [ProductW-1:0] product_t;
  typedef logic [WideW-1:0] wide_t;

  // ==========================================================================
  // Exponent of the code
  // ==========================================================================
  logic signed [ExponentW-1:0] exponent_q;
  logic signed [          8:0] code_step;
  logic signed [          8:0] whole;
  logic                        exp_clk;

  assign code_step = $signed({1'b0, code_i}) - $signed({1'b0, held_code_i});
  assign whole     = 9'(exponent_q >>> LowW);
  assign arg_o     = exponent_q[LowW-1:0];

  mvp_clock_gate u_exp_gate (
      .clk_i    (clk_i),
      .en_i     (load_i),
      .test_en_i(1'b0),
      .clk_o    (exp_clk)
  );

  always_ff @(posedge exp_clk) begin
    exponent_q <= $signed(coef_v_i) * code_step;
  end

  // ==========================================================================
  // Scaled reserve
  // ==========================================================================
  // Loading a new code drops a scaling still in flight, so a late result
  // cannot stand for the new code.
  logic     [          1:0] valid_q;
  logic     [LowW+LowW-1:0] low_product_q;
  logic     [ LeakSumW-1:0] high_product_q;
  logic                     whole_bit_q;
  product_t                 product_q;
  power_t                   reserve_q;
  logic                     reserve_valid_q;
  logic                     pipe_clk;

  logic     [LowW+LowW-1:0] low_product;
  logic     [ LeakSumW-1:0] high_product;
  int                       shift;
  wide_t                    wide;
  power_t                   reserve;

  assign low_product  = leak_sum_i[LowW-1:0] * exp_i[LowW-1:0];
  assign high_product = LeakSumW'(leak_sum_i[LeakSumW-1:LowW] * exp_i[LowW-1:0]);
  assign shift        = int'(whole) - LowW;

  always_comb begin
    reserve = '0;
    wide    = '0;
    if (shift > ShiftMax) begin
      reserve = (product_q != '0) ? '1 : '0;
    end else if (shift >= 0) begin
      wide    = wide_t'(product_q) << shift;
      reserve = (wide[WideW-1:PowerW] != '0) ? '1 : wide[PowerW-1:0];
    end else if (shift > ShiftMin) begin
      wide    = wide_t'(product_q) >> (-shift);
      reserve = (wide[WideW-1:PowerW] != '0) ? '1 : wide[PowerW-1:0];
    end
  end

  mvp_clock_gate u_pipe_gate (
      .clk_i    (clk_i),
      .en_i     (exp_valid_i || (|valid_q)),
      .test_en_i(1'b0),
      .clk_o    (pipe_clk)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q         <= '0;
      reserve_valid_q <= 1'b0;
    end else if (load_i) begin
      valid_q         <= '0;
      reserve_valid_q <= 1'b0;
    end else begin
      valid_q <= {valid_q[0], exp_valid_i};
      if (valid_q[1]) begin
        reserve_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge pipe_clk) begin
    if (exp_valid_i) begin
      low_product_q  <= low_product;
      high_product_q <= high_product;
      whole_bit_q    <= exp_i[EvalResW-1];
    end

    if (valid_q[0]) begin
      product_q <= product_t'(low_product_q) + (product_t'(high_product_q) << LowW)
          + (whole_bit_q ? (product_t'(leak_sum_i) << LowW) : '0);
    end

    if (valid_q[1]) begin
      reserve_q <= reserve;
    end
  end

  assign reserve_o       = reserve_q;
  assign reserve_valid_o = reserve_valid_q;

endmodule
