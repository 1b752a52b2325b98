// ============================================================================
// mvp_fv_vreg_plants.sv : core regulator models for the proofs
// ============================================================================

module mvp_fv_vreg_plants
  import mvp_pkg::*;
#(
    parameter int unsigned NUM_CORES = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic   [NUM_CORES-1:0] req_i,
    input vcode_t [NUM_CORES-1:0] vcode_i,
    input logic   [NUM_CORES-1:0] ack_i,

    // Work the regulators had in hand at reset
    input logic   [NUM_CORES-1:0] stale_i,
    input vcode_t [NUM_CORES-1:0] stale_code_i,

    output logic   [NUM_CORES-1:0] ack_q_o,
    output vcode_t [NUM_CORES-1:0] level_o,
    output logic   [NUM_CORES-1:0] stale_o
);

  // Not reset, like the board regulator: a core regulator moves to a code
  // only when it acknowledges, and one that had work in hand at reset
  // finishes that work with its first acknowledge
  logic   [NUM_CORES-1:0] ack_q;
  vcode_t [NUM_CORES-1:0] level_q;
  logic   [NUM_CORES-1:0] stale_q;
  vcode_t [NUM_CORES-1:0] stale_code_q;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_vreg
    logic ack_rise;
    assign ack_rise = ack_i[core] && !ack_q[core];

    always_ff @(posedge clk_i) begin
      ack_q[core] <= ack_i[core];
      if (ack_rise) begin
        level_q[core] <= stale_q[core] ? stale_code_q[core] : vcode_i[core];
      end
      if (!rst_ni) begin
        stale_q[core]      <= stale_i[core];
        stale_code_q[core] <= stale_code_i[core];
      end else if (ack_rise) begin
        stale_q[core] <= 1'b0;
      end
    end

    // Handshake rules, regulator side
    m_vreg_ack_rise :
    assume property (@(posedge clk_i) !ack_rise || req_i[core]);
    m_vreg_ack_fall :
    assume property (@(posedge clk_i) !(ack_q[core] && !ack_i[core]) || !req_i[core]);
  end

  assign ack_q_o = ack_q;
  assign level_o = level_q;
  assign stale_o = stale_q;

endmodule
