// ============================================================================
// mvp_fv_dvfs_seq.sv : frequency and voltage invariant on the sequencer
// ============================================================================

module mvp_fv_dvfs_seq
  import mvp_pkg::*;
  import mvp_fv_pkg::*;
#(
    parameter int unsigned NUM_CORES  = 2,
    // Zero keeps the shadow at its reset table, so every adoption adopts the
    // same group
    parameter bit          FREE_TABLE = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                        boundary_i,
    input logic                        auto_mode_i,
    input logic                        cfg_written_i,
    input logic        [         15:0] reg_timeout_i,
    input logic        [         15:0] clk_timeout_i,
    input logic                        reg_fault_i,
    input ratio_t      [NUM_CORES-1:0] sw_target_i,
    input target_set_t                 auto_target_i,
    input logic                        auto_target_valid_i,

    // Software side of the V/F group
    input logic      shadow_write_i,
    input vf_group_t shadow_data_i,
    input logic      commit_i,

    input logic                 rail_ack_i,
    input logic [NUM_CORES-1:0] ratio_ack_i,

    // Work the plants had in hand at reset
    input logic                   rail_stale_i,
    input vcode_t                 rail_stale_code_i,
    input logic   [NUM_CORES-1:0] ratio_stale_i,
    input ratio_t [NUM_CORES-1:0] ratio_stale_code_i
);

  localparam int unsigned BootRailAcks = 4;

  // ==========================================================================
  // V/F group registers
  // ==========================================================================
  // The shadow holds while a commit is pending, a commit is taken only when
  // the check passes, and adoption copies the shadow into the active group at
  // the end of the cycle of vf_adopt_o
  vf_group_t vf_active_q;
  vf_group_t vf_shadow_q;
  vf_group_t vf_shadow;
  vf_group_t shadow_data;
  logic      vf_pending_q;
  logic      vf_adopt;

  // HEADROOM is removed without per-core rails, so writes to it are ignored
  always_comb begin
    shadow_data          = shadow_data_i;
    shadow_data.headroom = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vf_active_q  <= vf_reset_group();
      vf_shadow_q  <= vf_reset_group();
      vf_pending_q <= 1'b0;
    end else if (vf_adopt && vf_pending_q) begin
      vf_active_q  <= vf_shadow;
      vf_pending_q <= 1'b0;
    end else if (!vf_pending_q) begin
      if (shadow_write_i) begin
        vf_shadow_q <= shadow_data;
      end else if (commit_i && commit_ok(vf_shadow, vf_active_q)) begin
        vf_pending_q <= 1'b1;
      end
    end
  end

  // The fixed table is selected here rather than in the register, because a
  // register written only under reset reads X in the proofs
  assign vf_shadow = FREE_TABLE ? vf_shadow_q : vf_reset_group();

  // ==========================================================================
  // Design
  // ==========================================================================
  vcode_t                       rail_vcode;
  logic                         rail_req;
  ratio_t     [NUM_CORES-1:0]   ratio;
  logic       [NUM_CORES-1:0]   ratio_req;
  logic                         reg_timeout;
  logic                         clk_timeout;
  rail_dvfs_t                   rail_status;
  core_dvfs_t [NUM_CORES-1:0]   core_status;

  // Shared rail only: the core regulator ports stay idle
  vcode_t     [NUM_CORES-1:0] core_vcode;
  logic       [NUM_CORES-1:0] core_vreq;
  logic       [NUM_CORES-1:0] core_timeout;
  core_vreg_t [NUM_CORES-1:0] vreg_status;
  vcode_t                     rail_floor;

  mvp_dvfs_seq #(
      .NUM_CORES   (NUM_CORES),
      .CORE_RAIL_EN(1'b0)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .boundary_i         (boundary_i),
      .auto_mode_i        (auto_mode_i),
      .cfg_written_i      (cfg_written_i),
      .reg_timeout_i      (reg_timeout_i),
      .clk_timeout_i      (clk_timeout_i),
      .core_timeout_i     ('0),
      .reg_fault_i        (reg_fault_i),
      .core_fault_i       ('0),
      .vf_active_i        (vf_active_q),
      .vf_shadow_i        (vf_shadow),
      .vf_pending_i       (vf_pending_q),
      .vf_adopt_o         (vf_adopt),
      .sw_target_i        (sw_target_i),
      .auto_target_i      (auto_target_i),
      .auto_target_valid_i(auto_target_valid_i),
      .rail_vcode_o       (rail_vcode),
      .rail_req_o         (rail_req),
      .rail_ack_i         (rail_ack_i),
      .ratio_o            (ratio),
      .ratio_req_o        (ratio_req),
      .ratio_ack_i        (ratio_ack_i),
      .core_vcode_o       (core_vcode),
      .core_vreq_o        (core_vreq),
      .core_vack_i        ('0),
      .reg_timeout_o      (reg_timeout),
      .clk_timeout_o      (clk_timeout),
      .core_timeout_o     (core_timeout),
      .rail_status_o      (rail_status),
      .core_status_o      (core_status),
      .core_vreg_status_o (vreg_status),
      .rail_floor_o       (rail_floor)
  );

`ifdef FORMAL
  // Proofs start in reset, which is the only reset. The plants start in any
  // state, which stands for whatever they were doing before it.
  logic first_cycle_q = 1'b1;
  logic rst_seen_q;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
    rst_seen_q    <= rst_ni;
  end

  m_reset_first: assume property (@(posedge clk_i) !first_cycle_q || !rst_ni);
  m_reset_once: assume property (@(posedge clk_i) first_cycle_q || rst_ni || !rst_seen_q);
`endif

  // CORE_REQ and CTRL change only with the write strobe, as in the register
  // file
  ratio_t [NUM_CORES-1:0] sw_target_q;
  logic                   auto_mode_q;

  always_ff @(posedge clk_i) begin
    sw_target_q <= sw_target_i;
    auto_mode_q <= auto_mode_i;
  end

  m_cfg_written: assume property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_written_i || (sw_target_i == sw_target_q && auto_mode_i == auto_mode_q));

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
  // BOOT_DONE, or at the latest the fourth rail acknowledge after reset, when
  // the plants hold the boot state
  logic [2:0] rail_acks_q;
  logic       synced;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_acks_q <= '0;
    end else if (rail_ack_rise && rail_acks_q < 3'(BootRailAcks)) begin
      rail_acks_q <= rail_acks_q + 3'd1;
    end
  end

  assign synced = rail_status.boot_done || rail_acks_q >= 3'(BootRailAcks);

  // ==========================================================================
  // Invariant
  // ==========================================================================
  vcode_t voltage;
  assign voltage = rail_req && rail_vcode < rail_level ? rail_vcode : rail_level;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_invariant
    ratio_t frequency;
    assign frequency = ratio_req[core] && ratio[core] > ratio_level[core]
        ? ratio[core] : ratio_level[core];

    a_frequency_legal: assert property (@(posedge clk_i) disable iff (!rst_ni)
        !synced || code_need(vf_active_q, frequency) <= need_t'(voltage));
  end

  a_adopt_pending: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !vf_adopt || vf_pending_q);

  // Every plant has acknowledged since reset
  a_stale_done: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !synced || (!rail_stale && ratio_stale == '0));

  // Acknowledged state as RAIL_STATUS and DVFS_STATUS show it
  a_rail_ack_state: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !synced || rail_status.ack == rail_level);

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_ack_state
    a_ratio_ack_state: assert property (@(posedge clk_i) disable iff (!rst_ni)
        !synced || core_status[core].ack == ratio_level[core]);
  end

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================
  // Ratios held by the sequencer: per core the goal, the acknowledged and
  // requested ratios and the capped ratio, then ratio 0, the search results,
  // the highest ratio and the capped highest ratio
  localparam int unsigned LemmaRatios = 4 * NUM_CORES + 6;

  logic   [NUM_CORES-1:0][1:0] core_boot;
  ratio_t [NUM_CORES-1:0]      core_ack;

  ratio_t [LemmaRatios-1:0] lemma_ratios;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_lemma
    assign core_boot[core]        = u_dut.core_boot_q[core];
    assign core_ack[core]         = core_status[core].ack;
    assign lemma_ratios[4*core]   = u_dut.goal_q[core];
    assign lemma_ratios[4*core+1] = core_ack[core];
    assign lemma_ratios[4*core+2] = u_dut.ratio_q[core];
    assign lemma_ratios[4*core+3] = core_ack[core] > u_dut.cap ? u_dut.cap : core_ack[core];
  end

  assign lemma_ratios[4*NUM_CORES]   = '0;
  assign lemma_ratios[4*NUM_CORES+1] = u_dut.ack_top;
  assign lemma_ratios[4*NUM_CORES+2] = u_dut.pend_top;
  assign lemma_ratios[4*NUM_CORES+3] = u_dut.cap;
  assign lemma_ratios[4*NUM_CORES+4] = u_dut.top_q;
  assign lemma_ratios[4*NUM_CORES+5] = u_dut.u_lemmas.capped_top;

  mvp_fv_dvfs_links #(
      .NUM_CORES   (NUM_CORES),
      .LEMMA_RATIOS(LemmaRatios)
  ) u_links (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .search_sound_i       (u_dut.u_table.search_sound),
      .results_sound_i      (u_dut.u_table.results_sound),
      .key_held_i           (u_dut.u_table.key_held),
      .stages_current_i     (u_dut.u_targets.stages_current),
      .core_consistent_i    (u_dut.u_lemmas.core_consistent),
      .core_boot_state_i    (u_dut.u_lemmas.core_boot_state),
      .ack_legal_i          (u_dut.u_lemmas.ack_legal),
      .rise_covered_i       (u_dut.u_lemmas.rise_covered),
      .lower_covered_i      (u_dut.u_lemmas.lower_covered),
      .adopt_lowers_only_i  (u_dut.u_lemmas.adopt_lowers_only),
      .adopt_top_covers_i   (u_dut.u_lemmas.adopt_top_covers),
      .adopt_target_covers_i(u_dut.u_lemmas.adopt_target_covers),
      .adopt_new_legal_i    (u_dut.u_lemmas.adopt_new_legal),
      .rail_consistent_i    (u_dut.u_lemmas.rail_consistent),
      .boot_consistent_i    (u_dut.u_lemmas.boot_consistent),
      .adopt_consistent_i   (u_dut.u_lemmas.adopt_consistent),
      .target_floor_i       (u_dut.u_lemmas.target_floor),
      .boot_state_i         (3'(u_dut.boot_state_q)),
      .rail_boot_i          (u_dut.rail_boot_q),
      .core_boot_i          (core_boot),
      .boot_done_i          (rail_status.boot_done),
      .adopting_i           (rail_status.adopting),
      .rail_req_i           (rail_req),
      .rail_ack_code_i      (rail_status.ack),
      .ratio_req_i          (ratio_req),
      .core_ack_code_i      (core_ack),
      .vf_active_i          (vf_active_q),
      .vf_shadow_i          (vf_shadow),
      .vf_pending_i         (vf_pending_q),
      .lemma_ratios_i       (lemma_ratios),
      .rail_acks_i          (rail_acks_q),
      .plant_rail_ack_i     (u_plants.rail_ack_q),
      .plant_rail_stale_i   (rail_stale),
      .plant_rail_level_i   (rail_level),
      .plant_ratio_ack_i    (u_plants.ratio_ack_q),
      .plant_ratio_stale_i  (ratio_stale),
      .plant_ratio_level_i  (ratio_level)
  );

`ifdef FORMAL
  // ==========================================================================
  // Covers: one rise and one fall of the rail after resynchronization, and
  // an adoption that changes the group
  // ==========================================================================
  logic rail_rose_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_rose_q <= 1'b0;
    end else if (synced && rail_level > BootVcode) begin
      rail_rose_q <= 1'b1;
    end
  end

  c_rail_rise_fall: cover property (@(posedge clk_i) disable iff (!rst_ni)
      rail_rose_q && rail_level == BootVcode);

  // Adoption of a group other than the active one
  c_table_change: cover property (@(posedge clk_i) disable iff (!rst_ni)
      vf_adopt && vf_shadow != vf_active_q);
`endif

endmodule
