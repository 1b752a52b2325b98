// ============================================================================
// mvp_alloc_share.sv : weighted share of a split amount
// ============================================================================

module mvp_alloc_share
  import mvp_pkg::*;
#(
    parameter int unsigned TagW  = 4,
    parameter int unsigned PoolW = 21
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [ TagW-1:0] tag_i,
    input  logic [      7:0] weight_i,
    input  logic [PoolW-1:0] pool_i,
    input  logic [     15:0] recip_i,
    input  logic [      3:0] exponent_i,
    output logic             ahead_valid_o,
    output logic [ TagW-1:0] ahead_tag_o,
    output logic             valid_o,
    output logic [ TagW-1:0] tag_o,
    output logic [PoolW-1:0] share_o,
    output logic             busy_o
);

  // ==========================================================================
  // Local types
  // ==========================================================================
  localparam int unsigned ScaleW = 24;
  localparam int unsigned LowW = 16;
  localparam int unsigned SumW = PoolW + ScaleW;

  typedef logic [TagW-1:0] tag_t;
  typedef logic [SumW-1:0] sum_t;

  // ==========================================================================
  // Pipeline
  // ==========================================================================
  // The reciprocal and the exponent hold for a whole pass, so they are read
  // in the stage that needs them. The pool is taken at issue, because its
  // selection by phase does not fit ahead of the multiplier.
  logic [3:0] valid_q;
  tag_t [3:0] tag_q;
  logic [ScaleW-1:0] scale_q;
  logic [PoolW-1:0] pool_q;
  logic [PoolW+LowW-1:0] low_product_q;
  logic [PoolW+ScaleW-LowW-1:0] high_product_q;
  sum_t sum_q;
  logic [PoolW-1:0] share_q;
  logic [PoolW-1:0] quotient;
  logic pipe_clk;

  assign quotient = PoolW'(sum_q >> (LowW + 32'(exponent_i)));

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
      valid_q <= {valid_q[2:0], valid_i};
    end
  end

  always_ff @(posedge pipe_clk) begin
    if (valid_i) begin
      tag_q[0] <= tag_i;
      scale_q  <= weight_i * recip_i;
      pool_q   <= pool_i;
    end

    if (valid_q[0]) begin
      tag_q[1]       <= tag_q[0];
      low_product_q  <= pool_q * scale_q[LowW-1:0];
      high_product_q <= pool_q * scale_q[ScaleW-1:LowW];
    end

    if (valid_q[1]) begin
      tag_q[2] <= tag_q[1];
      sum_q    <= sum_t'(low_product_q) + (sum_t'(high_product_q) << LowW);
    end

    if (valid_q[2]) begin
      tag_q[3] <= tag_q[2];
      share_q  <= quotient;
    end
  end

  assign ahead_valid_o = valid_q[2];
  assign ahead_tag_o   = tag_q[2];
  assign valid_o       = valid_q[3];
  assign tag_o         = tag_q[3];
  assign share_o       = share_q;
  assign busy_o        = |valid_q;

endmodule
