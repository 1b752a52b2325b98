// ============================================================================
// mvp_fv_apb_rules.sv : APB4 master rules assumed by the proofs
// ============================================================================

module mvp_fv_apb_rules
  import mvp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        apb_psel_i,
    input logic        apb_penable_i,
    input logic        apb_pwrite_i,
    input addr_t       apb_paddr_i,
    input logic [31:0] apb_pwdata_i,
    input logic [ 3:0] apb_pstrb_i,
    input logic [ 2:0] apb_pprot_i,
    input logic        apb_pready_i,

    // Reset was low in the cycle before
    output logic rst_seen_o
);

  // Environment state, so it is not reset with the block
  logic        apb_open_q;
  logic        rst_seen_q;
  logic        apb_pwrite_q;
  addr_t       apb_paddr_q;
  logic [31:0] apb_pwdata_q;
  logic [ 3:0] apb_pstrb_q;
  logic [ 2:0] apb_pprot_q;

  always_ff @(posedge clk_i) begin
    apb_open_q   <= apb_psel_i && !(apb_penable_i && apb_pready_i);
    rst_seen_q   <= rst_ni;
    apb_pwrite_q <= apb_pwrite_i;
    apb_paddr_q  <= apb_paddr_i;
    apb_pwdata_q <= apb_pwdata_i;
    apb_pstrb_q  <= apb_pstrb_i;
    apb_pprot_q  <= apb_pprot_i;
  end

  logic apb_held;
  assign apb_held = apb_pwrite_i == apb_pwrite_q && apb_paddr_i == apb_paddr_q
      && apb_pwdata_i == apb_pwdata_q && apb_pstrb_i == apb_pstrb_q
      && apb_pprot_i == apb_pprot_q;

  m_enable_needs_select: assume property (@(posedge clk_i) !apb_penable_i || apb_psel_i);
  m_open_access_held: assume property (@(posedge clk_i)
      !(rst_ni && rst_seen_q && apb_open_q) || (apb_psel_i && apb_penable_i && apb_held));
  m_enable_after_setup: assume property (@(posedge clk_i)
      !(rst_seen_q && apb_penable_i) || apb_open_q);

  assign rst_seen_o = rst_seen_q;

endmodule
