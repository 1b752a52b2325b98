// ============================================================================
// mvp_fv_dvfs_top.sv : frequency and voltage invariant on the top level
// ============================================================================

module mvp_fv_dvfs_top
  import mvp_pkg::*;
  import mvp_fv_pkg::*;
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
      .RESIDENCY_EN    (1'b1),
      .CORE_RAIL_EN    (1'b0)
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
      .core_vcode_o  (),
      .core_vreq_o   (),
      .core_vack_i   ('0),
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
  // Judged under the active V/F group of the register file, which the
  // strengthening below ties to the commit check
  vf_group_t vf_active;
  vf_group_t vf_shadow;
  logic      vf_pending;

  assign vf_active  = u_dut.vf_active;
  assign vf_shadow  = u_dut.vf_shadow;
  assign vf_pending = u_dut.vf_pending;

  vcode_t voltage;
  assign voltage = rail_req && rail_vcode < rail_level ? rail_vcode : rail_level;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_invariant
    ratio_t frequency;
    assign frequency = ratio_req[core] && ratio[core] > ratio_level[core]
        ? ratio[core] : ratio_level[core];

    a_frequency_legal: assert property (@(posedge clk_i) disable iff (!rst_ni)
        !synced || code_need(vf_active, frequency) <= need_t'(voltage));
  end

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================
  // The registered table check matches the shadow whenever a commit can
  // read it
  logic shadow_ok;

  assign shadow_ok = vf_rising(vf_shadow.codes)
      && code_need(vf_shadow, vf_shadow.ratio_min) <= need_t'(vf_shadow.vmax)
      && vf_shadow.vmax <= VmaxReset;

  a_check_current: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.u_regfile.vf_recheck_q || u_dut.u_regfile.vf_table_ok_q == shadow_ok);

  // Ratios held by the sequencer: per core the goal, the acknowledged and
  // requested ratios and the capped ratio, then ratio 0, the search results,
  // the highest ratio and the capped highest ratio
  localparam int unsigned LemmaRatios = 4 * NUM_CORES + 6;

  logic   [NUM_CORES-1:0][1:0] core_boot;
  ratio_t [NUM_CORES-1:0]      core_ack;
  ratio_t                      cap;

  ratio_t [LemmaRatios-1:0] lemma_ratios;

  assign cap = u_dut.u_dvfs_seq.cap;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_lemma
    assign core_boot[core]        = u_dut.u_dvfs_seq.core_boot_q[core];
    assign core_ack[core]         = u_dut.core_dvfs[core].ack;
    assign lemma_ratios[4*core]   = u_dut.u_dvfs_seq.goal_q[core];
    assign lemma_ratios[4*core+1] = core_ack[core];
    assign lemma_ratios[4*core+2] = u_dut.u_dvfs_seq.ratio_q[core];
    assign lemma_ratios[4*core+3] = core_ack[core] > cap ? cap : core_ack[core];
  end

  assign lemma_ratios[4*NUM_CORES]   = '0;
  assign lemma_ratios[4*NUM_CORES+1] = u_dut.u_dvfs_seq.ack_top;
  assign lemma_ratios[4*NUM_CORES+2] = u_dut.u_dvfs_seq.pend_top;
  assign lemma_ratios[4*NUM_CORES+3] = cap;
  assign lemma_ratios[4*NUM_CORES+4] = u_dut.u_dvfs_seq.top_q;
  assign lemma_ratios[4*NUM_CORES+5] = u_dut.u_dvfs_seq.u_lemmas.capped_top;

  mvp_fv_dvfs_links #(
      .NUM_CORES   (NUM_CORES),
      .LEMMA_RATIOS(LemmaRatios)
  ) u_links (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .search_sound_i       (u_dut.u_dvfs_seq.u_table.search_sound),
      .results_sound_i      (u_dut.u_dvfs_seq.u_table.results_sound),
      .key_held_i           (u_dut.u_dvfs_seq.u_table.key_held),
      .stages_current_i     (u_dut.u_dvfs_seq.u_targets.stages_current),
      .core_consistent_i    (u_dut.u_dvfs_seq.u_lemmas.core_consistent),
      .core_boot_state_i    (u_dut.u_dvfs_seq.u_lemmas.core_boot_state),
      .ack_legal_i          (u_dut.u_dvfs_seq.u_lemmas.ack_legal),
      .rise_covered_i       (u_dut.u_dvfs_seq.u_lemmas.rise_covered),
      .lower_covered_i      (u_dut.u_dvfs_seq.u_lemmas.lower_covered),
      .adopt_lowers_only_i  (u_dut.u_dvfs_seq.u_lemmas.adopt_lowers_only),
      .adopt_top_covers_i   (u_dut.u_dvfs_seq.u_lemmas.adopt_top_covers),
      .adopt_target_covers_i(u_dut.u_dvfs_seq.u_lemmas.adopt_target_covers),
      .adopt_new_legal_i    (u_dut.u_dvfs_seq.u_lemmas.adopt_new_legal),
      .rail_consistent_i    (u_dut.u_dvfs_seq.u_lemmas.rail_consistent),
      .boot_consistent_i    (u_dut.u_dvfs_seq.u_lemmas.boot_consistent),
      .adopt_consistent_i   (u_dut.u_dvfs_seq.u_lemmas.adopt_consistent),
      .target_floor_i       (u_dut.u_dvfs_seq.u_lemmas.target_floor),
      .boot_state_i         (3'(u_dut.u_dvfs_seq.boot_state_q)),
      .rail_boot_i          (u_dut.u_dvfs_seq.rail_boot_q),
      .core_boot_i          (core_boot),
      .boot_done_i          (u_dut.rail_dvfs.boot_done),
      .adopting_i           (u_dut.rail_dvfs.adopting),
      .rail_req_i           (rail_req),
      .rail_ack_code_i      (u_dut.rail_dvfs.ack),
      .ratio_req_i          (ratio_req),
      .core_ack_code_i      (core_ack),
      .vf_active_i          (vf_active),
      .vf_shadow_i          (vf_shadow),
      .vf_pending_i         (vf_pending),
      .lemma_ratios_i       (lemma_ratios),
      .rail_acks_i          (rail_acks_q),
      .plant_rail_ack_i     (u_plants.rail_ack_q),
      .plant_rail_stale_i   (rail_stale),
      .plant_rail_level_i   (rail_level),
      .plant_ratio_ack_i    (u_plants.ratio_ack_q),
      .plant_ratio_stale_i  (ratio_stale),
      .plant_ratio_level_i  (ratio_level)
  );

endmodule
