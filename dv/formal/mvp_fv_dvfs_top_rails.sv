// ============================================================================
// mvp_fv_dvfs_top_rails.sv : per-core rail invariant on the top level
// ============================================================================

module mvp_fv_dvfs_top_rails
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

    input logic [NUM_CORES-1:0] ratio_ack_i,
    input logic                 rail_ack_i,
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

  // Sums of up to three codes, as wide as in the register file's check
  typedef logic [VcodeW+1:0] sum_t;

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
  vcode_t       [NUM_CORES-1:0] core_vcode;
  logic         [NUM_CORES-1:0] core_vreq;
  logic                         irq;
  logic                         shutdown_req;

  mvp_pcu #(
      .NUM_CORES       (NUM_CORES),
      .CURRENT_LIMIT_EN(1'b1),
      .RESIDENCY_EN    (1'b1),
      .CORE_RAIL_EN    (1'b1)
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
      .core_vcode_o  (core_vcode),
      .core_vreq_o   (core_vreq),
      .core_vack_i   (core_vack_i),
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
  rail_dvfs_t                 rail_status;
  core_dvfs_t [NUM_CORES-1:0] core_status;
  core_vreg_t [NUM_CORES-1:0] vreg_status;
  logic       [          2:0] rail_acks_q;
  logic                       synced;

  assign rail_status = u_dut.rail_dvfs;
  assign core_status = u_dut.core_dvfs;
  assign vreg_status = u_dut.core_vreg;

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
  // Judged under the active V/F group of the register file
  vf_group_t vf_active;
  vf_group_t vf_shadow;
  logic      vf_pending;
  logic      vf_adopt;

  assign vf_active  = u_dut.vf_active;
  assign vf_shadow  = u_dut.vf_shadow;
  assign vf_pending = u_dut.vf_pending;
  assign vf_adopt   = u_dut.vf_adopt;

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

    a_frequency_legal: assert property (@(posedge clk_i) disable iff (!rst_ni)
        !synced || code_need(vf_active, frequency) <= need_t'(core_low));
    a_headroom_legal: assert property (@(posedge clk_i) disable iff (!rst_ni)
        !synced || need_t'(core_high) + need_t'(vf_active.headroom) <= need_t'(rail_low));
  end

  // Every plant has acknowledged since reset
  a_stale_done: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !synced || (!rail_stale && ratio_stale == '0 && vreg_stale == '0));

  // Acknowledged state as RAIL_STATUS, DVFS_STATUS and VREG_STATUS show it
  a_rail_ack_state: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !synced || rail_status.ack == rail_level);

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_ack_state
    a_ratio_ack_state: assert property (@(posedge clk_i) disable iff (!rst_ni)
        !synced || core_status[core].ack == ratio_level[core]);
    a_vreg_ack_state: assert property (@(posedge clk_i) disable iff (!rst_ni)
        !synced || vreg_status[core].ack == vreg_level[core]);
  end

  // ==========================================================================
  // V/F groups
  // ==========================================================================
  // The register file's checks with HEADROOM, on sums that never wrap: the
  // table check of one group and the ratio 0 check of a pair
  function automatic logic table_ok(vf_group_t group);
    return vf_rising(group.codes)
        && sum_t'(group.codes[group.ratio_min]) + sum_t'(group.guard) + sum_t'(group.headroom)
           <= sum_t'(group.vmax)
        && group.vmax <= VmaxReset && group.headroom <= group.vmax
        && sum_t'(group.vmax) <= sum_t'(ResyncCoreVcode) + sum_t'(group.headroom);
  endfunction

  function automatic logic pair_ok(vf_group_t shadow, vf_group_t active);
    sum_t need_shadow;
    sum_t need_active;
    sum_t need;
    sum_t limit;

    need_shadow = sum_t'(shadow.codes[0]) + sum_t'(shadow.guard);
    need_active = sum_t'(active.codes[0]) + sum_t'(active.guard);
    need = (need_active > need_shadow ? need_active : need_shadow)
        + (active.headroom > shadow.headroom ? sum_t'(active.headroom) : sum_t'(shadow.headroom));
    limit = active.vmax < shadow.vmax ? sum_t'(active.vmax) : sum_t'(shadow.vmax);
    return need <= limit;
  endfunction

  // Only groups the commit check accepts are held, and the reset group
  // until BOOT_DONE
  a_active_legal: assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_ok(vf_active) && pair_ok(vf_active, vf_active));
  a_pending_legal: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !vf_pending || (table_ok(vf_shadow) && pair_ok(vf_shadow, vf_active)));
  a_adopting_pending: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rail_status.adopting || vf_adopt) || vf_pending);
  a_boot_table: assert property (@(posedge clk_i) disable iff (!rst_ni)
      rail_status.boot_done || vf_active == vf_reset_group(1'b1));

  // The registered table check matches the shadow whenever a commit can
  // read it
  a_check_current: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.u_regfile.vf_recheck_q || u_dut.u_regfile.vf_table_ok_q == table_ok(vf_shadow));

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================
  // Sequencer invariants of the per-core rail proof, asserted by name
  a_core_consistent: assert property (@(posedge clk_i) disable iff (!rst_ni)
      &u_dut.u_dvfs_seq.u_lemmas.core_consistent);
  a_core_boot_state: assert property (@(posedge clk_i) disable iff (!rst_ni)
      &u_dut.u_dvfs_seq.u_lemmas.core_boot_state);
  a_rail_consistent: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.u_dvfs_seq.u_lemmas.rail_consistent);
  a_boot_consistent: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.u_dvfs_seq.u_lemmas.boot_consistent);
  a_adopt_consistent: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.u_dvfs_seq.u_lemmas.adopt_consistent);
  a_vreg_consistent: assert property (@(posedge clk_i) disable iff (!rst_ni)
      &u_dut.u_dvfs_seq.u_lemmas.g_rail_proof.vreg_consistent);
  a_vreg_boot_state: assert property (@(posedge clk_i) disable iff (!rst_ni)
      &u_dut.u_dvfs_seq.u_lemmas.g_rail_proof.vreg_boot_state);
  a_frequency_safe: assert property (@(posedge clk_i) disable iff (!rst_ni)
      &u_dut.u_dvfs_seq.u_lemmas.g_rail_proof.frequency_safe);
  a_headroom_safe: assert property (@(posedge clk_i) disable iff (!rst_ni)
      &u_dut.u_dvfs_seq.u_lemmas.g_rail_proof.headroom_safe);
  a_switch_legal: assert property (@(posedge clk_i) disable iff (!rst_ni)
      &u_dut.u_dvfs_seq.u_lemmas.g_rail_proof.switch_legal);
  a_rail_bounded: assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.u_dvfs_seq.u_lemmas.g_rail_proof.rail_bounded);

  // Rising-table lemma at the ratios the sequencer holds, proved for every
  // table and pair by vf_rising.lemma
  localparam int unsigned LemmaRatios = 5 * NUM_CORES + 1;

  ratio_t [LemmaRatios-1:0] lemma_ratios;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_lemma
    core_dvfs_t clock;

    assign clock = core_status[core];

    assign lemma_ratios[5*core]   = clock.ack;
    assign lemma_ratios[5*core+1] = clock.req;
    assign lemma_ratios[5*core+2] = u_dut.u_dvfs_seq.goal_q[core];
    assign lemma_ratios[5*core+3] = clock.pending && clock.req > clock.ack ? clock.req : clock.ack;
    assign lemma_ratios[5*core+4] = u_dut.u_dvfs_seq.vreg_goal[core];
  end

  assign lemma_ratios[5*NUM_CORES] = '0;

  logic active_rising;
  logic shadow_rising;

  assign active_rising = vf_rising(vf_active.codes);
  assign shadow_rising = vf_rising(vf_shadow.codes);

  for (genvar low = 0; low < LemmaRatios; low++) begin : g_lemma_low
    for (genvar high = 0; high < LemmaRatios; high++) begin : g_lemma_high
      if (low != high) begin : g_pair
        m_active_rising: assume property (@(posedge clk_i)
            !active_rising || rising_pair(vf_active.codes, lemma_ratios[low], lemma_ratios[high]));
        m_shadow_rising: assume property (@(posedge clk_i)
            !shadow_rising || rising_pair(vf_shadow.codes, lemma_ratios[low], lemma_ratios[high]));
      end
    end
  end

  // Plants: the rail acknowledges counted after reset match the boot step,
  // an acknowledge is low while its request is up, and the plants hold the
  // acknowledged codes once their trusted handshakes are done
  localparam logic [1:0] BootAcksDone = 2'd2;

  // Boot state codes of the sequencer
  // verilog_format: off
  localparam logic [2:0] StateWaitIdle = 3'd0;
  localparam logic [2:0] StateRailSafe = 3'd1;
  localparam logic [2:0] StateCores    = 3'd2;
  localparam logic [2:0] StateRail     = 3'd3;
  localparam logic [2:0] StateRun      = 3'd4;
  localparam logic [2:0] StateVregSafe = 3'd5;
  localparam logic [2:0] StateVregBoot = 3'd6;
  // verilog_format: on

  logic [2:0] boot_state;
  logic [1:0] rail_boot;
  logic [2:0] rail_acks_expected;
  logic       vreg_safe_step;
  logic       vreg_past_safe;

  assign boot_state = 3'(u_dut.u_dvfs_seq.boot_state_q);
  assign rail_boot  = u_dut.u_dvfs_seq.rail_boot_q;

  always_comb begin
    unique case (boot_state)
      StateWaitIdle: rail_acks_expected = 3'd0;
      StateRailSafe: rail_acks_expected = 3'(rail_boot);
      StateRail:     rail_acks_expected = 3'(BootAcksDone) + 3'(rail_boot);
      StateRun:      rail_acks_expected = 3'(BootRailAcks);
      default:       rail_acks_expected = 3'(BootAcksDone);
    endcase
  end

  assign vreg_safe_step = boot_state == StateVregSafe;
  assign vreg_past_safe = boot_state == StateCores || boot_state == StateVregBoot
      || boot_state == StateRail || boot_state == StateRun;

  a_rail_acks_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
      rail_acks_q == rail_acks_expected);
  a_rail_plant: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!rail_req || !u_plants.rail_ack_q)
      && (rail_acks_q == '0 || !rail_stale)
      && (rail_acks_q < 3'(BootAcksDone) || rail_level == rail_status.ack));

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_plant_links
    logic [1:0] ratio_boot;
    logic       vreg_boot_done;

    assign ratio_boot     = u_dut.u_dvfs_seq.core_boot_q[core];
    assign vreg_boot_done = u_dut.u_dvfs_seq.vreg_boot_done[core];

    a_ratio_plant: assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!ratio_req[core] || !u_plants.ratio_ack_q[core])
        && (ratio_boot == '0 || !ratio_stale[core])
        && (ratio_boot != BootAcksDone || ratio_level[core] == core_status[core].ack));
    a_vreg_plant: assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!core_vreq[core] || !vreg_ack_q[core])
        && (!(vreg_past_safe || (vreg_safe_step && vreg_status[core].ack == ResyncCoreVcode))
            || !vreg_stale[core])
        && (!(vreg_past_safe || (vreg_safe_step && vreg_boot_done))
            || vreg_level[core] == vreg_status[core].ack));
  end

endmodule
