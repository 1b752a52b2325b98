// ============================================================================
// mvp_fv_dvfs_top.sv : frequency and voltage invariant on the top level
// ============================================================================

module mvp_fv_dvfs_top
  import mvp_pkg::*;
#(
    parameter int unsigned NUM_CORES = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        apb_psel_i,
    input logic        apb_penable_i,
    input logic        apb_pwrite_i,
    input addr_t       apb_paddr_i,
    input logic [31:0] apb_pwdata_i,
    input logic [ 3:0] apb_pstrb_i,
    input logic [ 2:0] apb_pprot_i,

    input sensor_code_t [NUM_CORES-1:0] droop_code_i,
    input temp_t        [NUM_CORES-1:0] temp_code_i,
    input logic         [NUM_CORES-1:0] temp_valid_i,

    input logic         [NUM_CORES-1:0] snap_valid_i,
    input event_count_t [NUM_CORES-1:0] snap_count_i,
    input logic         [NUM_CORES-1:0] snap_last_i,

    input logic   [NUM_CORES-1:0] ratio_ack_i,
    input logic                   rail_ack_i,

    // Work the plants had in hand at reset
    input logic                   rail_stale_i,
    input vcode_t                 rail_stale_code_i,
    input logic   [NUM_CORES-1:0] ratio_stale_i,
    input ratio_t [NUM_CORES-1:0] ratio_stale_code_i
);

  localparam int unsigned BootRailAcks = 4;
  localparam int unsigned NeedW        = VcodeW + 1;

  typedef logic [NeedW-1:0] need_t;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic         [         31:0] apb_prdata;
  logic                         apb_pready;
  logic                         apb_pslverr;
  logic         [NUM_CORES-1:0] snap_req;
  logic         [NUM_CORES-1:0] snap_ready;
  logic         [NUM_CORES-1:0] stretch;
  throttle_t    [NUM_CORES-1:0] throttle;
  ratio_t       [NUM_CORES-1:0] ratio;
  logic         [NUM_CORES-1:0] ratio_req;
  vcode_t                       rail_vcode;
  logic                         rail_req;
  logic                         irq;
  logic                         shutdown_req;

  mvp_pcu #(
      .NUM_CORES       (NUM_CORES),
      .CURRENT_LIMIT_EN(1'b1),
      .RESIDENCY_EN    (1'b1)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .apb_psel_i    (apb_psel_i),
      .apb_penable_i (apb_penable_i),
      .apb_pwrite_i  (apb_pwrite_i),
      .apb_paddr_i   (apb_paddr_i),
      .apb_pwdata_i  (apb_pwdata_i),
      .apb_pstrb_i   (apb_pstrb_i),
      .apb_pprot_i   (apb_pprot_i),
      .apb_prdata_o  (apb_prdata),
      .apb_pready_o  (apb_pready),
      .apb_pslverr_o (apb_pslverr),
      .droop_code_i  (droop_code_i),
      .temp_code_i   (temp_code_i),
      .temp_valid_i  (temp_valid_i),
      .snap_req_o    (snap_req),
      .snap_valid_i  (snap_valid_i),
      .snap_ready_o  (snap_ready),
      .snap_count_i  (snap_count_i),
      .snap_last_i   (snap_last_i),
      .stretch_o     (stretch),
      .throttle_o    (throttle),
      .ratio_o       (ratio),
      .ratio_req_o   (ratio_req),
      .ratio_ack_i   (ratio_ack_i),
      .rail_vcode_o  (rail_vcode),
      .rail_req_o    (rail_req),
      .rail_ack_i    (rail_ack_i),
      .irq_o         (irq),
      .shutdown_req_o(shutdown_req)
  );

  // ==========================================================================
  // APB master rules
  // ==========================================================================
  logic rst_seen;

  mvp_fv_apb_rules u_apb_rules (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .apb_psel_i   (apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i (apb_pwrite_i),
      .apb_paddr_i  (apb_paddr_i),
      .apb_pwdata_i (apb_pwdata_i),
      .apb_pstrb_i  (apb_pstrb_i),
      .apb_pprot_i  (apb_pprot_i),
      .apb_pready_i (apb_pready),
      .rst_seen_o   (rst_seen)
  );

  // The V/F shadow keeps its reset table, so a commit adopts the same group
  logic vf_shadow_write;
  assign vf_shadow_write = apb_psel_i && apb_pwrite_i && apb_paddr_i >= RegVfShadow
      && apb_paddr_i <= RegVfCfgShadow;

  m_vf_shadow_kept: assume property (@(posedge clk_i) !vf_shadow_write);

`ifdef FORMAL
  // Proofs start in reset, which is the only reset. The plants start in any
  // state, which stands for whatever they were doing before it.
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  m_reset_first: assume property (@(posedge clk_i) !first_cycle_q || !rst_ni);
  m_reset_once: assume property (@(posedge clk_i) first_cycle_q || rst_ni || !rst_seen);
`endif

  // ==========================================================================
  // Plants
  // ==========================================================================
  logic                   rail_ack_rise;
  vcode_t                 rail_level;
  logic                   rail_stale;
  ratio_t [NUM_CORES-1:0] ratio_level;
  logic   [NUM_CORES-1:0] ratio_stale;

  mvp_fv_plants #(
      .NUM_CORES(NUM_CORES)
  ) u_plants (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rail_req_i        (rail_req),
      .rail_vcode_i      (rail_vcode),
      .rail_ack_i        (rail_ack_i),
      .ratio_req_i       (ratio_req),
      .ratio_i           (ratio),
      .ratio_ack_i       (ratio_ack_i),
      .rail_stale_i      (rail_stale_i),
      .rail_stale_code_i (rail_stale_code_i),
      .ratio_stale_i     (ratio_stale_i),
      .ratio_stale_code_i(ratio_stale_code_i),
      .rail_ack_rise_o   (rail_ack_rise),
      .rail_level_o      (rail_level),
      .rail_stale_o      (rail_stale),
      .ratio_level_o     (ratio_level),
      .ratio_stale_o     (ratio_stale)
  );

  // ==========================================================================
  // Resynchronization point
  // ==========================================================================
  // Step three ends with the fourth rail acknowledge after reset, and the
  // plants then hold the boot state
  logic [2:0] rail_acks_q;
  logic       synced;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_acks_q <= '0;
    end else if (rail_ack_rise && rail_req && !synced) begin
      rail_acks_q <= rail_acks_q + 3'd1;
    end
  end

  assign synced = rail_acks_q >= 3'(BootRailAcks);

  // ==========================================================================
  // Invariant
  // ==========================================================================
  // Reset table: CODE[r] = 100 + 2r and GUARD = 4
  function automatic need_t need(ratio_t ratio_code);
    return need_t'(VfResetBase) + need_t'(VfResetStep) * need_t'(ratio_code)
        + need_t'(GuardReset);
  endfunction

  vcode_t voltage;
  assign voltage = rail_req && rail_vcode < rail_level ? rail_vcode : rail_level;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_invariant
    ratio_t frequency;
    assign frequency = ratio_req[core] && ratio[core] > ratio_level[core]
        ? ratio[core] : ratio_level[core];

    a_frequency_legal: assert property (@(posedge clk_i) disable iff (!rst_ni)
        !synced || need(frequency) <= need_t'(voltage));
  end

endmodule
