// ============================================================================
// mvp_dvfs_seq.sv : rail and ratio handshake sequencer
// ============================================================================

module mvp_dvfs_seq
  import mvp_pkg::*;
  import mvp_dvfs_pkg::*;
#(
    parameter int unsigned NUM_CORES    = 16,
    parameter bit          CORE_RAIL_EN = 1'b1
) (
    input  logic                        clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        boundary_i,
    input  logic                        auto_mode_i,
    input  logic                        cfg_written_i,
    input  logic        [         15:0] reg_timeout_i,
    input  logic        [         15:0] clk_timeout_i,
    input  logic        [         15:0] core_timeout_i,
    input  logic                        reg_fault_i,
    input  logic        [NUM_CORES-1:0] core_fault_i,
    input  vf_group_t                   vf_active_i,
    input  vf_group_t                   vf_shadow_i,
    input  logic                        vf_pending_i,
    output logic                        vf_adopt_o,
    input  ratio_t      [NUM_CORES-1:0] sw_target_i,
    input  target_set_t                 auto_target_i,
    input  logic                        auto_target_valid_i,
    output vcode_t                      rail_vcode_o,
    output logic                        rail_req_o,
    input  logic                        rail_ack_i,
    output ratio_t      [NUM_CORES-1:0] ratio_o,
    output logic        [NUM_CORES-1:0] ratio_req_o,
    input  logic        [NUM_CORES-1:0] ratio_ack_i,
    output vcode_t      [NUM_CORES-1:0] core_vcode_o,
    output logic        [NUM_CORES-1:0] core_vreq_o,
    input  logic        [NUM_CORES-1:0] core_vack_i,
    output logic                        reg_timeout_o,
    output logic                        clk_timeout_o,
    output logic        [NUM_CORES-1:0] core_timeout_o,
    output rail_dvfs_t                  rail_status_o,
    output core_dvfs_t  [NUM_CORES-1:0] core_status_o,
    output core_vreg_t  [NUM_CORES-1:0] core_vreg_status_o,
    output vcode_t                      rail_floor_o
);

  `include "mvp_assert.svh"

  if ((NUM_CORES < 2) || (NUM_CORES > MaxCores)) begin : g_num_cores_check
    $error("mvp_dvfs_seq: NUM_CORES must be 2 to %0d", MaxCores);
  end

  // ==========================================================================
  // Sequencer state
  // ==========================================================================
  boot_state_e                 boot_state_q;
  logic                        boot_done;
  logic                        adopting_q;
  logic                        adopt_start;
  logic                        adopt_done;
  logic                        vf_adopt_q;
  logic                        act;
  logic                        fault_hold;

  // Per core
  ratio_t      [NUM_CORES-1:0] core_ack_q;
  ratio_t      [NUM_CORES-1:0] ratio_q;
  logic        [NUM_CORES-1:0] ratio_req_q;
  logic        [NUM_CORES-1:0] timed_out_q;
  boot_count_t [NUM_CORES-1:0] core_boot_q;
  logic        [NUM_CORES-1:0] core_idle;
  logic        [NUM_CORES-1:0] core_quiet;
  logic        [NUM_CORES-1:0] core_acked;
  logic        [NUM_CORES-1:0] core_lower;
  logic        [NUM_CORES-1:0] core_raise;
  logic        [NUM_CORES-1:0] core_boot_issue;
  logic        [NUM_CORES-1:0] core_fit;
  logic        [NUM_CORES-1:0] core_capped;
  logic        [NUM_CORES-1:0] core_capped_worst;
  logic        [NUM_CORES-1:0] core_boot_done;
  logic                        clk_timeout_q;

  // Rail
  vcode_t                      rail_ack_q;
  vcode_t                      rail_code_q;
  logic                        rail_req_q;
  boot_count_t                 rail_boot_q;
  logic                        rail_boot_done;
  logic                        rail_idle;
  logic                        rail_quiet;
  logic                        rail_lower_pending;
  logic                        rail_raise;
  logic                        rail_lower;
  logic                        rail_boot_step;
  logic                        rail_boot_issue;
  logic                        rail_boot_restart;
  logic                        reg_timeout_q;

  // Core regulators, all zero without per-core rails
  ratio_t      [NUM_CORES-1:0] vreg_goal;
  ratio_t      [NUM_CORES-1:0] rule_goal;
  logic        [NUM_CORES-1:0] vreg_idle;
  logic        [NUM_CORES-1:0] vreg_boot_done;
  logic        [NUM_CORES-1:0] vreg_rise_ok;
  logic        [NUM_CORES-1:0] vreg_adopt_free;
  logic        [NUM_CORES-1:0] vreg_adopt_ready;
  logic                        vreg_rail_target_ok;
  logic                        vreg_rail_target_steady;
  logic                        vreg_rail_fit;
  vcode_t                      vreg_rail_target;
  vcode_t                      vreg_held_floor;
  logic                        vreg_boot_restart;
  vcode_t                      rail_goal;

  // ==========================================================================
  // Table limits
  // ==========================================================================
  // RMAX, the adoption cap and the highest ratios legal at the acknowledged
  // rail code and at the rail target, each valid once searched for the
  // present table and code
  ratio_t                      rmax;
  logic                        rmax_valid;
  ratio_t                      cap;
  logic                        cap_valid;
  ratio_t                      ack_top;
  logic                        ack_valid;
  ratio_t                      pend_top;
  logic                        pend_valid;
  logic                        pend_search;
  logic                        limits_valid;
  logic                        limit_found;
  logic                        cap_search;
  vcode_t                      rail_target_d;
  vcode_t                      rail_target_q;
  ratio_t                      top_q;

  mvp_dvfs_table #(
      .CORE_RAIL_EN(CORE_RAIL_EN)
  ) u_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .vf_active_i   (vf_active_i),
      .vf_shadow_i   (vf_shadow_i),
      .table_change_i(vf_adopt_q),
      .adopt_start_i (adopt_start),
      .adopting_i    (adopting_q),
      .pend_search_i (pend_search),
      .rail_ack_i    (rail_ack_q),
      .rail_target_i (rail_target_q),
      .rail_ratio_i  (top_q),
      .rail_code_o   (rail_target_d),
      .cap_search_o  (cap_search),
      .rmax_o        (rmax),
      .rmax_valid_o  (rmax_valid),
      .cap_o         (cap),
      .cap_valid_o   (cap_valid),
      .ack_top_o     (ack_top),
      .ack_valid_o   (ack_valid),
      .pend_top_o    (pend_top),
      .pend_valid_o  (pend_valid),
      .limit_found_o (limit_found)
  );

  assign limits_valid = rmax_valid && (!adopting_q || cap_valid);

  // ==========================================================================
  // Targets and rail target
  // ==========================================================================
  ratio_t [NUM_CORES-1:0] target_q;
  ratio_t [NUM_CORES-1:0] goal_q;

  mvp_dvfs_targets #(
      .NUM_CORES(NUM_CORES)
  ) u_targets (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_written_i      (cfg_written_i),
      .auto_mode_i        (auto_mode_i),
      .sw_target_i        (sw_target_i),
      .auto_target_i      (auto_target_i),
      .auto_target_valid_i(auto_target_valid_i),
      .ratio_min_i        (vf_active_i.ratio_min),
      .rmax_i             (rmax),
      .rmax_valid_i       (rmax_valid),
      .cap_i              (cap),
      .limit_found_i      (limit_found),
      .adopting_i         (adopting_q),
      .adopt_start_i      (adopt_start),
      .adopt_end_i        (vf_adopt_q),
      .core_ack_i         (core_ack_q),
      .core_acked_i       (|core_acked),
      .rail_code_i        (rail_target_d),
      .cap_search_i       (cap_search),
      .target_o           (target_q),
      .goal_o             (goal_q),
      .top_o              (top_q),
      .rail_target_o      (rail_target_q)
  );

  // Each stage is valid one cycle after the stage before it, and all of them
  // drop as soon as a limit is searched again. Decisions wait for the last.
  logic [TargetStages-1:0] stage_valid_d;
  logic [TargetStages-1:0] stage_valid_q;
  logic                    settled;

  assign stage_valid_d = limits_valid ? {stage_valid_q[TargetStages-2:0], 1'b1} : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= stage_valid_d;
    end
  end

  assign settled    = stage_valid_q[TargetStages-1] && limits_valid;

  // ==========================================================================
  // Rules
  // ==========================================================================
  // The ratio and rail rules of both rail structures are decided here. With
  // per-core rails the two core code rules are decided beside their
  // handshakes in mvp_dvfs_vreg, which returns vreg_rise_ok for rule 3 and
  // the rail target and fit for rule 2.

  // A timeout pulse blocks like the fault bit it sets one cycle later
  assign fault_hold = reg_fault_i || reg_timeout_q;
  assign act        = boot_done && settled && !vf_adopt_q && !adopt_start && !adopt_done;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      // Rule 1, and the caps while adopting
      core_lower[core] = act && core_idle[core] && (rule_goal[core] < core_ack_q[core]);

      // Rule 3, held in the cycle of a rail decrease. With per-core rails
      // the ratio is checked against its own core code instead.
      if (CORE_RAIL_EN) begin
        core_raise[core] = act && core_idle[core] && !adopting_q && !fault_hold &&
            (rule_goal[core] > core_ack_q[core]) && vreg_rise_ok[core];
      end else begin
        core_raise[core] = act && core_idle[core] && !adopting_q && !fault_hold &&
            !rail_lower_pending && !rail_lower && ack_valid &&
            (goal_q[core] > core_ack_q[core]) && (goal_q[core] <= ack_top);
      end

      core_boot_issue[core] = (boot_state_q == BootCores) && core_idle[core] &&
          !core_boot_done[core];

      // Every ratio the core may run at, and its goal, are legal at the rail
      // target
      core_fit[core] = (core_ack_q[core] <= pend_top) && (ratio_q[core] <= pend_top) &&
          (goal_q[core] <= pend_top);

      core_capped[core] = core_quiet[core] && (core_ack_q[core] <= cap);

      // A timed-out clock handshake is taken at its higher ratio
      core_capped_worst[core] = (core_quiet[core] || timed_out_q[core]) &&
          (core_ack_q[core] <= cap) && (ratio_q[core] <= cap);
    end
  end

  // Rule 2. The decrease is decided in one cycle on the highest ratio legal
  // at exactly the code it requests.
  assign pend_search = !CORE_RAIL_EN && boot_done && settled && !adopting_q &&
      (rail_target_q < rail_ack_q);

  // With per-core rails the rail follows the core codes, and a decrease
  // needs every core's higher code plus HEADROOM under the new code
  // With per-core rails a frozen core's goal may be limited further while
  // adopting
  assign rule_goal = CORE_RAIL_EN ? vreg_goal : goal_q;

  if (CORE_RAIL_EN) begin : g_rail_rules
    // The rail-wide ratio checks serve the shared rail only
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_checks;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_checks = pend_valid ^ (|core_fit) ^ (|core_capped);
    assign rail_goal = vreg_rail_target;
    assign rail_raise = act && !fault_hold && rail_idle && vreg_rail_target_ok &&
        (vreg_rail_target > rail_ack_q);
    assign rail_lower = act && !fault_hold && !adopting_q && rail_idle && vreg_rail_target_ok &&
        (vreg_rail_target < rail_ack_q) && vreg_rail_fit;
  end else begin : g_rail_rules
    assign rail_goal = rail_target_q;
    assign rail_raise = act && !fault_hold && rail_idle && (rail_target_q > rail_ack_q);
    assign rail_lower = act && !fault_hold && !adopting_q && rail_idle &&
        (rail_target_q < rail_ack_q) && pend_valid && (&core_fit) && !(|timed_out_q);
  end

  assign rail_boot_step = (boot_state_q == BootRailSafe) || (boot_state_q == BootRail);
  assign rail_boot_issue = rail_boot_step && rail_idle && !fault_hold &&
      (rail_boot_q != BootCountDone);

  // With per-core rails an adoption does not wait on a timed-out handshake,
  // and switches once every core is legal under both groups
  //
  // Both adoption rules take every handshake as quiet, with no request and
  // no acknowledge in the cycle before, instead of idle. They gate every
  // rule, and a reduction over all of this cycle's acknowledges would not
  // fit the clock after the input delay. A ready core has its code target
  // looked up, so the switch takes the rail target's steadiness alone.
  if (CORE_RAIL_EN) begin : g_adopt_rules
    assign adopt_start = boundary_i && vf_pending_i && boot_done && !adopting_q && !vf_adopt_q &&
        (&(core_quiet | timed_out_q)) && (&vreg_adopt_free) && rail_quiet;

    assign adopt_done = adopting_q && settled && !vf_adopt_q && (&core_capped_worst) &&
        (&vreg_adopt_ready) && rail_quiet && vreg_rail_target_steady &&
        (rail_ack_q >= vreg_rail_target);
  end else begin : g_adopt_rules
    assign adopt_start = boundary_i && vf_pending_i && boot_done && !adopting_q && !vf_adopt_q &&
        (&core_quiet) && rail_quiet;

    assign adopt_done = adopting_q && settled && !vf_adopt_q && (&core_capped) && rail_quiet &&
        (rail_ack_q >= rail_target_q);
  end

  // ==========================================================================
  // Ratio handshakes
  // ==========================================================================
  logic core_boot_step;

  assign core_boot_step = (boot_state_q == BootCores);

  mvp_dvfs_ratio #(
      .NUM_CORES(NUM_CORES)
  ) u_ratio (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clk_timeout_i(clk_timeout_i),
      .boot_cores_i (core_boot_step),
      .boot_issue_i (core_boot_issue),
      .lower_i      (core_lower),
      .raise_i      (core_raise),
      .goal_i       (rule_goal),
      .ratio_o      (ratio_q),
      .ratio_req_o  (ratio_req_q),
      .ratio_ack_i  (ratio_ack_i),
      .ack_o        (core_ack_q),
      .timed_out_o  (timed_out_q),
      .idle_o       (core_idle),
      .quiet_o      (core_quiet),
      .acked_o      (core_acked),
      .boot_done_o  (core_boot_done),
      .boot_count_o (core_boot_q),
      .clk_timeout_o(clk_timeout_q)
  );

  // ==========================================================================
  // Rail handshake
  // ==========================================================================
  logic rail_boot_safe;

  assign rail_boot_safe = (boot_state_q == BootRailSafe);
  assign rail_boot_done = (rail_boot_q == BootCountDone);

  mvp_dvfs_rail #(
      .CORE_RAIL_EN(CORE_RAIL_EN)
  ) u_rail (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_timeout_i  (reg_timeout_i),
      .reg_fault_i    (reg_fault_i),
      .vf_active_i    (vf_active_i),
      .boot_issue_i   (rail_boot_issue),
      .boot_safe_i    (rail_boot_safe),
      .boot_step_i    (rail_boot_step),
      .boot_restart_i (rail_boot_restart),
      .raise_i        (rail_raise),
      .lower_i        (rail_lower),
      .goal_i         (rail_goal),
      .held_floor_i   (vreg_held_floor),
      .rail_vcode_o   (rail_code_q),
      .rail_req_o     (rail_req_q),
      .rail_ack_i     (rail_ack_i),
      .ack_o          (rail_ack_q),
      .idle_o         (rail_idle),
      .quiet_o        (rail_quiet),
      .lower_pending_o(rail_lower_pending),
      .boot_count_o   (rail_boot_q),
      .reg_timeout_o  (reg_timeout_q),
      .rail_floor_o   (rail_floor_o)
  );

  // ==========================================================================
  // Core regulators
  // ==========================================================================
  if (CORE_RAIL_EN) begin : g_vreg
    logic boot_safe;
    logic boot_final;

    assign boot_safe  = boot_state_q == BootVregSafe;
    assign boot_final = boot_state_q == BootVregBoot;

    mvp_dvfs_vreg #(
        .NUM_CORES(NUM_CORES)
    ) u_vreg (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .vf_active_i         (vf_active_i),
        .vf_shadow_i         (vf_shadow_i),
        .adopting_i          (adopting_q),
        .table_change_i      (adopt_start || vf_adopt_q),
        .act_i               (act),
        .fault_hold_i        (fault_hold),
        .core_timeout_i      (core_timeout_i),
        .core_fault_i        (core_fault_i),
        .boot_safe_i         (boot_safe),
        .boot_final_i        (boot_final),
        .boot_restart_i      (vreg_boot_restart),
        .goal_i              (goal_q),
        .ratio_ack_i         (core_ack_q),
        .ratio_req_i         (ratio_q),
        .clk_timed_out_i     (timed_out_q),
        .rail_ack_i          (rail_ack_q),
        .rail_lower_pending_i(rail_lower_pending),
        .rail_lower_i        (rail_lower),
        .core_vack_i         (core_vack_i),
        .core_vcode_o        (core_vcode_o),
        .core_vreq_o         (core_vreq_o),
        .core_timeout_o      (core_timeout_o),
        .core_vreg_status_o  (core_vreg_status_o),
        .goal_o              (vreg_goal),
        .idle_o              (vreg_idle),
        .boot_done_o         (vreg_boot_done),
        .ratio_rise_ok_o     (vreg_rise_ok),
        .adopt_free_o        (vreg_adopt_free),
        .adopt_ready_o       (vreg_adopt_ready),
        .rail_target_o       (vreg_rail_target),
        .rail_target_ok_o    (vreg_rail_target_ok),
        .rail_target_steady_o(vreg_rail_target_steady),
        .rail_fit_o          (vreg_rail_fit),
        .held_floor_o        (vreg_held_floor)
    );
  end else begin : g_vreg
    // Inputs of the core regulators are ignored without per-core rails
    /* verilator lint_off UNUSEDSIGNAL */
    logic [NUM_CORES-1:0] unused_vreg;
    logic [         15:0] unused_timeout;
    logic                 unused_rules;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_vreg = core_vack_i ^ core_fault_i ^ core_capped_worst ^ vreg_adopt_free ^
        vreg_adopt_ready;
    assign unused_timeout = core_timeout_i;
    assign unused_rules = vreg_rail_target_ok ^ vreg_rail_fit ^ (|vreg_rail_target) ^
        vreg_boot_restart ^ (|vreg_held_floor) ^ vreg_rail_target_steady;

    // verilog_format: off
    assign core_vcode_o            = '0;
    assign core_vreq_o             = '0;
    assign core_timeout_o          = '0;
    assign core_vreg_status_o      = '0;
    assign vreg_goal               = goal_q;
    assign vreg_idle               = '1;
    assign vreg_boot_done          = '1;
    assign vreg_rise_ok            = '0;
    assign vreg_adopt_free         = '1;
    assign vreg_adopt_ready        = '1;
    assign vreg_rail_target        = '0;
    assign vreg_rail_target_ok     = 1'b0;
    assign vreg_rail_target_steady = 1'b0;
    assign vreg_rail_fit           = 1'b0;
    assign vreg_held_floor         = '0;
    // verilog_format: on
  end


  // ==========================================================================
  // Resynchronization and adoption
  // ==========================================================================
  mvp_dvfs_boot #(
      .NUM_CORES   (NUM_CORES),
      .CORE_RAIL_EN(CORE_RAIL_EN)
  ) u_boot (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .rail_ack_i         (rail_ack_i),
      .ratio_ack_i        (ratio_ack_i),
      .core_vack_i        (core_vack_i),
      .rail_idle_i        (rail_idle),
      .rail_boot_done_i   (rail_boot_done),
      .core_idle_i        (core_idle),
      .core_boot_done_i   (core_boot_done),
      .vreg_idle_i        (vreg_idle),
      .vreg_boot_done_i   (vreg_boot_done),
      .adopt_start_i      (adopt_start),
      .adopt_done_i       (adopt_done),
      .boot_state_o       (boot_state_q),
      .boot_done_o        (boot_done),
      .rail_boot_restart_o(rail_boot_restart),
      .vreg_boot_restart_o(vreg_boot_restart),
      .adopting_o         (adopting_q),
      .vf_adopt_o         (vf_adopt_q)
  );

  // ==========================================================================
  // Proof invariants
  // ==========================================================================
  mvp_dvfs_lemmas #(
      .NUM_CORES   (NUM_CORES),
      .CORE_RAIL_EN(CORE_RAIL_EN)
  ) u_lemmas (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .vf_active_i         (vf_active_i),
      .vf_shadow_i         (vf_shadow_i),
      .boot_state_i        (boot_state_q),
      .boot_done_i         (boot_done),
      .adopting_i          (adopting_q),
      .vf_adopt_i          (vf_adopt_q),
      .stage_valid_i       (stage_valid_q),
      .cap_i               (cap),
      .cap_valid_i         (cap_valid),
      .top_i               (top_q),
      .rail_target_i       (rail_target_q),
      .core_ack_i          (core_ack_q),
      .ratio_i             (ratio_q),
      .ratio_req_i         (ratio_req_q),
      .timed_out_i         (timed_out_q),
      .core_boot_done_i    (core_boot_done),
      .core_boot_i         (core_boot_q),
      .rail_ack_i          (rail_ack_q),
      .rail_code_i         (rail_code_q),
      .rail_req_i          (rail_req_q),
      .rail_boot_i         (rail_boot_q),
      .rail_lower_pending_i(rail_lower_pending),
      .rail_boot_step_i    (rail_boot_step),
      .vreg_status_i       (core_vreg_status_o),
      .vreg_boot_done_i    (vreg_boot_done),
      .vreg_rail_target_i  (vreg_rail_target)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign vf_adopt_o = vf_adopt_q;
  assign rail_vcode_o = rail_code_q;
  assign rail_req_o = rail_req_q;
  assign ratio_o = ratio_q;
  assign ratio_req_o = ratio_req_q;
  assign reg_timeout_o = reg_timeout_q;
  assign clk_timeout_o = clk_timeout_q;

  assign rail_status_o = '{
          ack: rail_ack_q,
          req: rail_code_q,
          target: rail_goal,
          pending: rail_req_q,
          boot_done: boot_done,
          adopting: adopting_q
      };

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      core_status_o[core] = '{
          ack: core_ack_q[core],
          req: ratio_q[core],
          target: target_q[core],
          pending: ratio_req_q[core],
          timed_out: timed_out_q[core]
      };
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  localparam int unsigned NeedW = VcodeW + 1;

  typedef logic [NeedW-1:0] need_t;

  function automatic need_t need_of(input vf_table_t codes, input vcode_t guard,
                                    input ratio_t ratio);
    return need_t'(codes[ratio]) + need_t'(guard);
  endfunction

  vcode_t rail_voltage;
  vcode_t vmax_low;

  assign rail_voltage = rail_lower_pending ? rail_code_q : rail_ack_q;
  assign vmax_low     = (vf_shadow_i.vmax < vf_active_i.vmax) ? vf_shadow_i.vmax : vf_active_i.vmax;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_assert
    ratio_t frequency;
    need_t  frequency_need;

    assign frequency      = (ratio_q[core] > core_ack_q[core]) ? ratio_q[core] : core_ack_q[core];
    assign frequency_need = need_of(vf_active_i.codes, vf_active_i.guard, frequency);

    // Frequency and voltage invariant
    `MVP_ASSERT(a_freq_legal, boot_done |-> (frequency_need <= need_t'(rail_voltage)), clk_i,
                rst_ni)

    // No rise under a regulator fault or while adopting
    `MVP_ASSERT(a_ratio_fault,
                reg_fault_i && !ratio_req_o[core] |=>
                !ratio_req_o[core] || (ratio_o[core] <= core_ack_q[core]),
                clk_i, rst_ni)
    `MVP_ASSERT(a_ratio_adopt,
                adopting_q && !ratio_req_o[core] |=>
                !ratio_req_o[core] || (ratio_o[core] <= core_ack_q[core]),
                clk_i, rst_ni)
  end

  // A quiet handshake is idle, because an acknowledge rises only with its
  // request once the resynchronization has ended
  `MVP_ASSERT(a_rail_quiet, boot_done && rail_quiet |-> rail_idle, clk_i, rst_ni)
  `MVP_ASSERT(a_core_quiet, boot_done |-> ((core_quiet & ~core_idle) == '0), clk_i, rst_ni)

  `MVP_ASSERT(a_rail_fault, reg_fault_i && !rail_req_o |=> !rail_req_o, clk_i, rst_ni)
  `MVP_ASSERT(a_rail_adopt,
              adopting_q && !rail_req_o |=> !rail_req_o || (rail_vcode_o > rail_ack_q), clk_i,
              rst_ni)

  // The rail is never requested above VMAX, nor above the lower VMAX while
  // adopting
  vcode_t rail_limit;
  need_t  top_need;

  assign rail_limit = adopting_q ? vmax_low : vf_active_i.vmax;
  assign top_need   = need_of(vf_active_i.codes, vf_active_i.guard, top_q);

  `MVP_ASSERT(a_rail_vmax, rail_req_o |-> rail_vcode_o <= rail_limit, clk_i, rst_ni)

  // A settled rail target is the code of the highest goal
  `MVP_ASSERT(a_rail_target_settled, settled && !adopting_q && $stable(top_q)
                                     |-> need_t'(rail_target_q) == top_need, clk_i, rst_ni)

  // Per-core invariant in both parts, under the active group, and at the
  // switch under the new group as well
  if (CORE_RAIL_EN) begin : g_vreg_assert
    need_t rail_low;

    assign rail_low = (rail_req_q && (rail_code_q < rail_ack_q)) ? need_t'(rail_code_q) :
        need_t'(rail_ack_q);

    for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
      /* verilator lint_off UNUSEDSIGNAL */
      core_vreg_t vreg;
      /* verilator lint_on UNUSEDSIGNAL */
      ratio_t     frequency;
      need_t      code_low;
      need_t      code_high;
      need_t      need_active;
      need_t      need_shadow;

      assign vreg = core_vreg_status_o[core];
      assign frequency = (ratio_q[core] > core_ack_q[core]) ? ratio_q[core] : core_ack_q[core];
      assign code_low = (vreg.pending && (vreg.req < vreg.ack)) ? need_t'(vreg.req) :
          need_t'(vreg.ack);
      assign code_high = (vreg.pending && (vreg.req > vreg.ack)) ? need_t'(vreg.req) :
          need_t'(vreg.ack);
      assign need_active = need_of(vf_active_i.codes, vf_active_i.guard, frequency);
      assign need_shadow = need_of(vf_shadow_i.codes, vf_shadow_i.guard, frequency);

      `MVP_ASSERT(a_vreg_quiet,
                  boot_done && vreg_adopt_free[core] && !vreg.timed_out |-> vreg_idle[core], clk_i,
                  rst_ni)
      `MVP_ASSERT(a_core_frequency, boot_done |-> need_active <= code_low, clk_i, rst_ni)
      `MVP_ASSERT(a_core_headroom,
                  boot_done |-> code_high + need_t'(vf_active_i.headroom) <= rail_low, clk_i,
                  rst_ni)
      `MVP_ASSERT(a_core_switch,
                  vf_adopt_q |-> (need_shadow <= code_low) &&
                  (code_high + need_t'(vf_shadow_i.headroom) <= rail_low),
                  clk_i, rst_ni)
    end
  end
`endif

  // ==========================================================================
  // Cover points
  // ==========================================================================
`ifndef SYNTHESIS
  logic [NUM_CORES-1:0] cover_above;
  logic [NUM_CORES-1:0] cover_below;
  logic [NUM_CORES-1:0] cover_over_cap;
  logic [NUM_CORES-1:0] cover_rise_waits;
  logic                 cover_handshakes_idle;
  logic                 cover_busy;

  assign cover_handshakes_idle = rail_idle && (&core_idle);
  assign cover_busy            = rail_req_o || (|ratio_req_o);

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_cover
    assign cover_above[core]      = ratio_o[core] > core_ack_q[core];
    assign cover_below[core]      = ratio_o[core] < core_ack_q[core];
    assign cover_over_cap[core]   = core_ack_q[core] > cap;
    assign cover_rise_waits[core] = core_idle[core] && (goal_q[core] > core_ack_q[core]);
  end

  // Handshakes in both directions
  `MVP_COVER(c_ratio_raise, |(ratio_req_o & ~$past(ratio_req_o) & cover_above), clk_i, rst_ni)
  `MVP_COVER(c_ratio_lower, |(ratio_req_o & ~$past(ratio_req_o) & cover_below), clk_i, rst_ni)
  `MVP_COVER(c_rail_raise, boot_done && $rose(rail_req_o) && (rail_code_q > rail_ack_q), clk_i,
             rst_ni)
  `MVP_COVER(c_rail_lower, boot_done && $rose(rail_req_o) && (rail_code_q < rail_ack_q), clk_i,
             rst_ni)

  // Targets moving during a decrease, and the mode during a transition
  `MVP_COVER(c_target_moves_in_decrease,
             rail_req_o && (rail_code_q < rail_ack_q) && (target_q != $past(target_q)), clk_i,
             rst_ni)
  `MVP_COVER(c_fault_in_auto_mode, auto_mode_i && reg_fault_i, clk_i, rst_ni)
  `MVP_COVER(c_mode_switch_in_transition, cover_busy && (auto_mode_i != $past(auto_mode_i)), clk_i,
             rst_ni)

  // Regulator acknowledge that never comes, the safe state and the fault clear
  `MVP_COVER(c_reg_timeout, reg_timeout_o, clk_i, rst_ni)
  `MVP_COVER(c_reg_fault_lowers, reg_fault_i && ((ratio_req_o & ~$past(ratio_req_o)
             & cover_below) != '0), clk_i, rst_ni)
  `MVP_COVER(c_reg_fault_holds_rise, reg_fault_i && boot_done && (|cover_rise_waits), clk_i, rst_ni)
  `MVP_COVER(c_reg_fault_cleared, $fell(reg_fault_i), clk_i, rst_ni)

  // Clock-generator timeout, and the rail held above its target meanwhile
  `MVP_COVER(c_clk_timeout, clk_timeout_o, clk_i, rst_ni)
  `MVP_COVER(c_clk_fault_holds_rail,
             boot_done && (|timed_out_q) && rail_idle && (rail_target_q < rail_ack_q), clk_i,
             rst_ni)

  // Table adoption
  `MVP_COVER(c_adopt_waits_idle,
             boundary_i && vf_pending_i && boot_done && !adopting_q && !cover_handshakes_idle,
             clk_i, rst_ni)
  `MVP_COVER(c_adopt_rail_first, adopting_q && $rose(rail_req_o) && (rail_code_q > rail_ack_q),
             clk_i, rst_ni)
  `MVP_COVER(c_adopt_ratio_capped, adopting_q && (|(ratio_req_o & ~$past(ratio_req_o)
             & cover_below & cover_over_cap)), clk_i, rst_ni)
  `MVP_COVER(c_adopt_done, vf_adopt_o, clk_i, rst_ni)

  // Every rule of each rail structure acting. With per-core rails the core
  // code rules are covered in mvp_dvfs_vreg.
  if (CORE_RAIL_EN) begin : g_rule_cover
    `MVP_COVER(c_rails_ratio_lower, |core_lower, clk_i, rst_ni)
    `MVP_COVER(c_rails_ratio_raise, |core_raise, clk_i, rst_ni)
    `MVP_COVER(c_rails_rail_raise, rail_raise, clk_i, rst_ni)
    `MVP_COVER(c_rails_rail_lower, rail_lower, clk_i, rst_ni)

    // An adoption held by a faulted core that does not fit the new group
    `MVP_COVER(c_adopt_waits_fault, adopting_q && (|(core_fault_i & ~vreg_adopt_ready)), clk_i,
               rst_ni)
  end else begin : g_rule_cover
    `MVP_COVER(c_shared_ratio_lower, |core_lower, clk_i, rst_ni)
    `MVP_COVER(c_shared_ratio_raise, |core_raise, clk_i, rst_ni)
    `MVP_COVER(c_shared_rail_raise, rail_raise, clk_i, rst_ni)
    `MVP_COVER(c_shared_rail_lower, rail_lower, clk_i, rst_ni)
  end
`endif

endmodule
