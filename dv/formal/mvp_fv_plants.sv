// ============================================================================
// mvp_fv_plants.sv : regulator and clock-generator models for the proofs
// ============================================================================

module mvp_fv_plants
  import mvp_pkg::*;
#(
    parameter int unsigned NUM_CORES = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic   rail_req_i,
    input vcode_t rail_vcode_i,
    input logic   rail_ack_i,

    input logic   [NUM_CORES-1:0] ratio_req_i,
    input ratio_t [NUM_CORES-1:0] ratio_i,
    input logic   [NUM_CORES-1:0] ratio_ack_i,

    // Work the plants had in hand at reset
    input logic                   rail_stale_i,
    input vcode_t                 rail_stale_code_i,
    input logic   [NUM_CORES-1:0] ratio_stale_i,
    input ratio_t [NUM_CORES-1:0] ratio_stale_code_i,

    output logic                   rail_ack_rise_o,
    output vcode_t                 rail_level_o,
    output logic                   rail_stale_o,
    output ratio_t [NUM_CORES-1:0] ratio_level_o,
    output logic   [NUM_CORES-1:0] ratio_stale_o
);

  // Not reset: reset does not reach the regulator or the clock generators.
  // Each one moves to a code only when it acknowledges. A plant that had work
  // in hand at reset finishes that work with its first acknowledge.
  logic   rail_ack_q;
  vcode_t rail_level_q;
  logic   rail_stale_q;
  vcode_t rail_stale_code_q;

  logic   [NUM_CORES-1:0] ratio_ack_q;
  ratio_t [NUM_CORES-1:0] ratio_level_q;
  logic   [NUM_CORES-1:0] ratio_stale_q;
  ratio_t [NUM_CORES-1:0] ratio_stale_code_q;

  logic rail_ack_rise;
  assign rail_ack_rise = rail_ack_i && !rail_ack_q;

  always_ff @(posedge clk_i) begin
    rail_ack_q <= rail_ack_i;
    if (rail_ack_rise) begin
      rail_level_q <= rail_stale_q ? rail_stale_code_q : rail_vcode_i;
    end
    if (!rst_ni) begin
      rail_stale_q      <= rail_stale_i;
      rail_stale_code_q <= rail_stale_code_i;
    end else if (rail_ack_rise) begin
      rail_stale_q <= 1'b0;
    end
  end

  // Handshake rules, regulator side
  m_rail_ack_rise: assume property (@(posedge clk_i) !rail_ack_rise || rail_req_i);
  m_rail_ack_fall: assume property (@(posedge clk_i) !(rail_ack_q && !rail_ack_i) || !rail_req_i);

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_clock
    logic ack_rise;
    assign ack_rise = ratio_ack_i[core] && !ratio_ack_q[core];

    always_ff @(posedge clk_i) begin
      ratio_ack_q[core] <= ratio_ack_i[core];
      if (ack_rise) begin
        ratio_level_q[core] <= ratio_stale_q[core] ? ratio_stale_code_q[core] : ratio_i[core];
      end
      if (!rst_ni) begin
        ratio_stale_q[core]      <= ratio_stale_i[core];
        ratio_stale_code_q[core] <= ratio_stale_code_i[core];
      end else if (ack_rise) begin
        ratio_stale_q[core] <= 1'b0;
      end
    end

    // Handshake rules, clock-generator side
    m_ratio_ack_rise: assume property (@(posedge clk_i) !ack_rise || ratio_req_i[core]);
    m_ratio_ack_fall: assume property (@(posedge clk_i)
        !(ratio_ack_q[core] && !ratio_ack_i[core]) || !ratio_req_i[core]);
  end

  assign rail_ack_rise_o = rail_ack_rise;
  assign rail_level_o    = rail_level_q;
  assign rail_stale_o    = rail_stale_q;
  assign ratio_level_o   = ratio_level_q;
  assign ratio_stale_o   = ratio_stale_q;

endmodule
