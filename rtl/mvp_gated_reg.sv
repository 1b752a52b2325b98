// ============================================================================
// mvp_gated_reg.sv : register behind its own clock gate
// ============================================================================

module mvp_gated_reg #(
    parameter int unsigned             WIDTH       = 32,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop reset
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic             en_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  `include "mvp_assert.svh"

  logic             gated_clk;
  logic [WIDTH-1:0] value_q;

  mvp_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .test_en_i(1'b0),
      .clk_o    (gated_clk)
  );

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= RESET_VALUE;
    end else begin
      value_q <= d_i;
    end
  end

  assign q_o = value_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `MVP_ASSERT(a_load, en_i |=> q_o == $past(d_i), clk_i, rst_ni)
  `MVP_ASSERT(a_hold, !en_i |=> $stable(q_o), clk_i, rst_ni)

endmodule
