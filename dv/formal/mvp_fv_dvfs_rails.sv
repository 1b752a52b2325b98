// ============================================================================
// mvp_fv_dvfs_rails.sv : per-core rail invariant on the sequencer
// ============================================================================

module mvp_fv_dvfs_rails
  import mvp_pkg::*;
  import mvp_fv_pkg::*;
#(
    parameter int unsigned NUM_CORES = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                        boundary_i,
    input logic                        auto_mode_i,
    input logic                        cfg_written_i,
    input logic        [         15:0] reg_timeout_i,
    input logic        [         15:0] clk_timeout_i,
    input logic        [         15:0] core_timeout_i,
    input logic                        reg_fault_i,
    input logic        [NUM_CORES-1:0] core_fault_i,
    input ratio_t      [NUM_CORES-1:0] sw_target_i,
    input target_set_t                 auto_target_i,
    input logic                        auto_target_valid_i,

    // Software side of the V/F group
    input logic      shadow_write_i,
    input vf_group_t shadow_data_i,
    input logic      commit_i,

    input logic                 rail_ack_i,
    input logic [NUM_CORES-1:0] ratio_ack_i,
    input logic [NUM_CORES-1:0] core_vack_i,

    // Work the plants had in hand at reset
    input logic                   rail_stale_i,
    input vcode_t                 rail_stale_code_i,
    input logic   [NUM_CORES-1:0] ratio_stale_i,
    input ratio_t [NUM_CORES-1:0] ratio_stale_code_i,
    input logic   [NUM_CORES-1:0] vreg_stale_i,
    input vcode_t [NUM_CORES-1:0] vreg_stale_code_i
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
  logic      vf_pending_q;
  logic      vf_adopt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vf_active_q  <= vf_reset_group(1'b1);
      vf_shadow_q  <= vf_reset_group(1'b1);
      vf_pending_q <= 1'b0;
    end else if (vf_adopt && vf_pending_q) begin
      vf_active_q  <= vf_shadow_q;
      vf_pending_q <= 1'b0;
    end else if (!vf_pending_q) begin
      if (shadow_write_i) begin
        vf_shadow_q <= shadow_data_i;
      end else if (commit_i && commit_ok(vf_shadow_q, vf_active_q, 1'b1)) begin
        vf_pending_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  vcode_t                     rail_vcode;
  logic                       rail_req;
  ratio_t     [NUM_CORES-1:0] ratio;
  logic       [NUM_CORES-1:0] ratio_req;
  vcode_t     [NUM_CORES-1:0] core_vcode;
  logic       [NUM_CORES-1:0] core_vreq;
  logic                       reg_timeout;
  logic                       clk_timeout;
  logic       [NUM_CORES-1:0] core_timeout;
  rail_dvfs_t                 rail_status;
  core_dvfs_t [NUM_CORES-1:0] core_status;
  core_vreg_t [NUM_CORES-1:0] vreg_status;
  vcode_t                     rail_floor;

  mvp_dvfs_seq #(
      .NUM_CORES   (NUM_CORES),
      .CORE_RAIL_EN(1'b1)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .boundary_i         (boundary_i),
      .auto_mode_i        (auto_mode_i),
      .cfg_written_i      (cfg_written_i),
      .reg_timeout_i      (reg_timeout_i),
      .clk_timeout_i      (clk_timeout_i),
      .core_timeout_i     (core_timeout_i),
      .reg_fault_i        (reg_fault_i),
      .core_fault_i       (core_fault_i),
      .vf_active_i        (vf_active_q),
      .vf_shadow_i        (vf_shadow_q),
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
      .core_vack_i        (core_vack_i),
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

  m_reset_first :
  assume property (@(posedge clk_i) !first_cycle_q || !rst_ni);
  m_reset_once :
  assume property (@(posedge clk_i) first_cycle_q || rst_ni || !rst_seen_q);
`endif

  // CORE_REQ and CTRL change only with the write strobe, as in the register
  // file
  ratio_t [NUM_CORES-1:0] sw_target_q;
  logic                   auto_mode_q;

  always_ff @(posedge clk_i) begin
    sw_target_q <= sw_target_i;
    auto_mode_q <= auto_mode_i;
  end

  m_cfg_written :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_written_i || (sw_target_i == sw_target_q && auto_mode_i == auto_mode_q));

  // ==========================================================================
  // Plants
  // ==========================================================================
  logic                   rail_ack_rise;
  vcode_t                 rail_level;
  logic                   rail_stale;
  ratio_t [NUM_CORES-1:0] ratio_level;
  logic   [NUM_CORES-1:0] ratio_stale;
  logic   [NUM_CORES-1:0] vreg_ack_q;
  vcode_t [NUM_CORES-1:0] vreg_level;
  logic   [NUM_CORES-1:0] vreg_stale;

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

  mvp_fv_vreg_plants #(
      .NUM_CORES(NUM_CORES)
  ) u_vreg_plants (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (core_vreq),
      .vcode_i     (core_vcode),
      .ack_i       (core_vack_i),
      .stale_i     (vreg_stale_i),
      .stale_code_i(vreg_stale_code_i),
      .ack_q_o     (vreg_ack_q),
      .level_o     (vreg_level),
      .stale_o     (vreg_stale)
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
  // Invariant, both parts per core
  // ==========================================================================
  // Rail voltage: the lower of the plant's code and any requested code
  vcode_t rail_low;
  assign rail_low = rail_req && rail_vcode < rail_level ? rail_vcode : rail_level;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_invariant
    ratio_t frequency;
    vcode_t core_low;
    vcode_t core_high;

    assign frequency = ratio_req[core] && ratio[core] > ratio_level[core]
        ? ratio[core] : ratio_level[core];
    assign core_low = core_vreq[core] && core_vcode[core] < vreg_level[core]
        ? core_vcode[core] : vreg_level[core];
    assign core_high = core_vreq[core] && core_vcode[core] > vreg_level[core]
        ? core_vcode[core] : vreg_level[core];

    a_frequency_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !synced || code_need(
        vf_active_q, frequency
    ) <= need_t'(core_low));
    a_headroom_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !synced || need_t'(core_high) + need_t'(vf_active_q.headroom) <= need_t'(rail_low));
  end

  a_adopt_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !vf_adopt || vf_pending_q);

  // Every plant has acknowledged since reset
  a_stale_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !synced || (!rail_stale && ratio_stale == '0 && vreg_stale == '0));

  // Acknowledged state as RAIL_STATUS, DVFS_STATUS and VREG_STATUS show it
  a_rail_ack_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !synced || rail_status.ack == rail_level);

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_ack_state
    a_ratio_ack_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !synced || core_status[core].ack == ratio_level[core]);
    a_vreg_ack_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !synced || vreg_status[core].ack == vreg_level[core]);
  end

  // Only groups the commit check accepts are held
  a_active_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_legal(vf_active_q, 1'b1));
  a_pending_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !vf_pending_q || commit_ok(
      vf_shadow_q, vf_active_q, 1'b1
  ));

`ifdef FORMAL
  // A core code rise after resynchronization, which needs the rail to rise
  // first
  c_core_code_rise: cover property (@(posedge clk_i) disable iff (!rst_ni)
      rail_status.boot_done && vreg_level[0] > BootVcode);
`endif

  a_adopting_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rail_status.adopting || vf_adopt) || vf_pending_q);
  a_boot_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rail_status.boot_done || vf_active_q == vf_reset_group(
      1'b1
  ));

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================
  // Sequencer invariants, shared-rail ones that still apply and those of
  // the per-core rail section
  a_core_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &u_dut.u_lemmas.core_consistent);
  a_core_boot_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &u_dut.u_lemmas.core_boot_state);
  a_rail_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.u_lemmas.rail_consistent);
  a_boot_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.u_lemmas.boot_consistent);
  a_adopt_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.u_lemmas.adopt_consistent);
  a_vreg_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      &u_dut.u_lemmas.g_rail_proof.vreg_consistent);
  a_vreg_boot_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      &u_dut.u_lemmas.g_rail_proof.vreg_boot_state);
  a_frequency_safe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      &u_dut.u_lemmas.g_rail_proof.frequency_safe);
  a_headroom_safe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      &u_dut.u_lemmas.g_rail_proof.headroom_safe);
  a_switch_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      &u_dut.u_lemmas.g_rail_proof.switch_legal);
  a_rail_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.u_lemmas.g_rail_proof.rail_bounded);

  // Rising-table lemma at the ratios the sequencer holds, proved for every
  // table and pair by vf_rising.lemma
  localparam int unsigned LemmaRatios = 5 * NUM_CORES + 1;

  ratio_t [LemmaRatios-1:0] lemma_ratios;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_lemma
    assign lemma_ratios[5*core]   = core_status[core].ack;
    assign lemma_ratios[5*core+1] = u_dut.ratio_q[core];
    assign lemma_ratios[5*core+2] = u_dut.goal_q[core];
    assign lemma_ratios[5*core+3] = u_dut.u_lemmas.g_rail_proof.frequency[core];
    assign lemma_ratios[5*core+4] = u_dut.vreg_goal[core];
  end

  assign lemma_ratios[5*NUM_CORES] = '0;

  logic active_rising;
  logic shadow_rising;

  assign active_rising = vf_rising(vf_active_q.codes);
  assign shadow_rising = vf_rising(vf_shadow_q.codes);

  for (genvar low = 0; low < LemmaRatios; low++) begin : g_lemma_low
    for (genvar high = 0; high < LemmaRatios; high++) begin : g_lemma_high
      if (low != high) begin : g_pair
        m_active_rising :
        assume property (@(posedge clk_i) !active_rising || rising_pair(
            vf_active_q.codes, lemma_ratios[low], lemma_ratios[high]
        ));
        m_shadow_rising :
        assume property (@(posedge clk_i) !shadow_rising || rising_pair(
            vf_shadow_q.codes, lemma_ratios[low], lemma_ratios[high]
        ));
      end
    end
  end

  // Plants: the rail acknowledges counted after reset match the boot step,
  // an acknowledge is low while its request is up, and the plants hold the
  // acknowledged codes once their trusted handshakes are done
  localparam logic [1:0] BootAcksDone = 2'd2;

  logic [2:0] rail_acks_expected;
  logic [2:0] boot_state;

  assign boot_state = 3'(u_dut.boot_state_q);

  always_comb begin
    unique case (boot_state)
      3'd0:    rail_acks_expected = 3'd0;
      3'd1:    rail_acks_expected = 3'(u_dut.rail_boot_q);
      3'd3:    rail_acks_expected = 3'(BootAcksDone) + 3'(u_dut.rail_boot_q);
      3'd4:    rail_acks_expected = 3'(BootRailAcks);
      default: rail_acks_expected = 3'(BootAcksDone);
    endcase
  end

  a_rail_acks_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rail_acks_q == rail_acks_expected);
  a_rail_plant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!rail_req || !u_plants.rail_ack_q)
      && (rail_acks_q == '0 || !rail_stale)
      && (rail_acks_q < 3'(BootAcksDone) || rail_level == rail_status.ack));

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_plant_links
    logic [1:0] ratio_boot;
    logic       vreg_safe_step;
    logic       vreg_past_safe;

    assign ratio_boot = u_dut.core_boot_q[core];
    assign vreg_safe_step = boot_state == 3'd5;
    assign vreg_past_safe = boot_state == 3'd2 || boot_state == 3'd6 || boot_state == 3'd3
        || boot_state == 3'd4;

    a_ratio_plant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!ratio_req[core] || !u_plants.ratio_ack_q[core])
        && (ratio_boot == '0 || !ratio_stale[core])
        && (ratio_boot != BootAcksDone || ratio_level[core] == core_status[core].ack));
    a_vreg_plant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!core_vreq[core] || !vreg_ack_q[core])
        && (!(vreg_past_safe || (vreg_safe_step && vreg_status[core].ack == ResyncCoreVcode))
            || !vreg_stale[core])
        && (!(vreg_past_safe || (vreg_safe_step && u_dut.vreg_boot_done[core]))
            || vreg_level[core] == vreg_status[core].ack));
  end

endmodule
