// ============================================================================
// mvp_dvfs_vreg.sv : core regulator handshakes and rail target
// ============================================================================

module mvp_dvfs_vreg
  import mvp_pkg::*;
  import mvp_dvfs_pkg::*;
#(
    parameter int unsigned NUM_CORES = 16
) (
    input  logic                       clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  vf_group_t                  vf_active_i,
    input  vf_group_t                  vf_shadow_i,
    input  logic                       adopting_i,
    input  logic                       table_change_i,
    input  logic                       act_i,
    input  logic                       fault_hold_i,
    input  logic       [         15:0] core_timeout_i,
    input  logic       [NUM_CORES-1:0] core_fault_i,
    input  logic                       boot_safe_i,
    input  logic                       boot_final_i,
    input  logic                       boot_restart_i,
    input  ratio_t     [NUM_CORES-1:0] goal_i,
    input  ratio_t     [NUM_CORES-1:0] ratio_ack_i,
    input  ratio_t     [NUM_CORES-1:0] ratio_req_i,
    input  logic       [NUM_CORES-1:0] clk_timed_out_i,
    input  vcode_t                     rail_ack_i,
    input  logic                       rail_lower_pending_i,
    input  logic                       rail_lower_i,
    input  logic       [NUM_CORES-1:0] core_vack_i,
    output vcode_t     [NUM_CORES-1:0] core_vcode_o,
    output logic       [NUM_CORES-1:0] core_vreq_o,
    output logic       [NUM_CORES-1:0] core_timeout_o,
    output core_vreg_t [NUM_CORES-1:0] core_vreg_status_o,
    output ratio_t     [NUM_CORES-1:0] goal_o,
    output logic       [NUM_CORES-1:0] idle_o,
    output logic       [NUM_CORES-1:0] boot_done_o,
    output logic       [NUM_CORES-1:0] ratio_rise_ok_o,
    output logic       [NUM_CORES-1:0] adopt_free_o,
    output logic       [NUM_CORES-1:0] adopt_ready_o,
    output vcode_t                     rail_target_o,
    output logic                       rail_target_ok_o,
    output logic                       rail_target_steady_o,
    output logic                       rail_fit_o,
    output vcode_t                     held_floor_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Local types and constants
  // ==========================================================================
  localparam int unsigned NeedW = VcodeW + 1;

  typedef logic [NeedW-1:0] need_t;

  function automatic vcode_t vcode_max(input vcode_t a, input vcode_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic vcode_t vcode_min(input vcode_t a, input vcode_t b);
    return (a < b) ? a : b;
  endfunction

  // A code fits a room, the rail code less HEADROOM with its borrow on top
  function automatic logic fits(input vcode_t code, input need_t room);
    return !room[VcodeW] && (code <= room[VcodeW-1:0]);
  endfunction

  // A code fits the active room, and while adopting the shadow room too
  function automatic logic fits_both(input vcode_t code, input need_t room,
                                     input need_t shadow_room, input logic adopting);
    return fits(code, room) && (!adopting || fits(code, shadow_room));
  endfunction

  // ==========================================================================
  // Headroom and limits
  // ==========================================================================
  // While adopting every test takes the larger HEADROOM and the lower VMAX
  vcode_t headroom;
  vcode_t vmax_limit;

  assign headroom = (adopting_i && (vf_shadow_i.headroom > vf_active_i.headroom)) ?
      vf_shadow_i.headroom : vf_active_i.headroom;
  assign vmax_limit = (adopting_i && (vf_shadow_i.vmax < vf_active_i.vmax)) ? vf_shadow_i.vmax :
      vf_active_i.vmax;

  // Room under the acknowledged rail for the HEADROOM of each group. While
  // adopting, a code fits under the larger HEADROOM exactly when it fits
  // under both, which keeps the compare of the two HEADROOMs off the rules.
  need_t ack_room;
  need_t ack_room_shadow;

  assign ack_room        = need_t'(rail_ack_i) - need_t'(vf_active_i.headroom);
  assign ack_room_shadow = need_t'(rail_ack_i) - need_t'(vf_shadow_i.headroom);

  // ==========================================================================
  // Core code targets
  // ==========================================================================
  // The highest ratio each core may run at, and the ratio its code target
  // is looked up for. While adopting no ratio rises, so the code target is
  // the need of the lower of the goal and the present ratio. A frozen core
  // cannot move its code, so while adopting its goal is limited, one ratio
  // at a time, until its lower code covers the need.
  ratio_t [NUM_CORES-1:0] frequency;
  vcode_t [NUM_CORES-1:0] code_low;
  ratio_t [NUM_CORES-1:0] goal;
  ratio_t [NUM_CORES-1:0] limit_q;
  ratio_t [NUM_CORES-1:0] key_ratio;
  vcode_t [NUM_CORES-1:0] target_code;
  logic   [NUM_CORES-1:0] target_valid;
  logic   [NUM_CORES-1:0] target_at_frequency;
  logic   [NUM_CORES-1:0] within_goal;
  logic   [NUM_CORES-1:0] limit_step;
  logic                   limit_clk;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      frequency[core] = (ratio_req_i[core] > ratio_ack_i[core]) ? ratio_req_i[core] :
          ratio_ack_i[core];
      goal[core] = (limit_q[core] < goal_i[core]) ? limit_q[core] : goal_i[core];

      // Both ratios at or below the goal, compared apart from its minimum
      within_goal[core] = (ratio_req_i[core] <= limit_q[core]) &&
          (ratio_req_i[core] <= goal_i[core]) && (ratio_ack_i[core] <= limit_q[core]) &&
          (ratio_ack_i[core] <= goal_i[core]);

      key_ratio[core] = goal[core];
      if (adopting_i && (frequency[core] < goal[core])) begin
        key_ratio[core] = frequency[core];
      end
      limit_step[core] = adopting_i && core_fault_i[core] && target_valid[core] &&
          (target_code[core] > code_low[core]) && (key_ratio[core] != '0);
    end
  end

  mvp_clock_gate u_limit_gate (
      .clk_i    (clk_i),
      .en_i     (table_change_i || (|limit_step)),
      .test_en_i(1'b0),
      .clk_o    (limit_clk)
  );

  always_ff @(posedge limit_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '1;
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (table_change_i) begin
          limit_q[core] <= '1;
        end else if (limit_step[core]) begin
          limit_q[core] <= key_ratio[core] - ratio_t'(1);
        end
      end
    end
  end

  mvp_dvfs_codes #(
      .NUM_CORES(NUM_CORES)
  ) u_codes (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .vf_active_i   (vf_active_i),
      .vf_shadow_i   (vf_shadow_i),
      .adopting_i    (adopting_i),
      .table_change_i(table_change_i),
      .key_ratio_i   (key_ratio),
      .frequency_i   (frequency),
      .code_o        (target_code),
      .valid_o       (target_valid),
      .at_frequency_o(target_at_frequency)
  );


  // ==========================================================================
  // Timeout prescaler
  // ==========================================================================
  // Counted exactly like the clock timeouts, on a prescaler of its own
  tick_count_t                 tick_limit;
  logic                        any_counting;
  logic                        tick;

  logic        [NUM_CORES-1:0] counting;

  assign any_counting = |counting;

  mvp_timeout_tick u_timeout (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .timeout_i   (core_timeout_i),
      .count_i     (any_counting),
      .tick_o      (tick),
      .tick_limit_o(tick_limit)
  );

  // ==========================================================================
  // Core regulator handshakes
  // ==========================================================================
  vcode_t [NUM_CORES-1:0] ack_code;
  vcode_t [NUM_CORES-1:0] req_code;
  logic   [NUM_CORES-1:0] pending;
  logic   [NUM_CORES-1:0] timed_out;
  logic   [NUM_CORES-1:0] expired;
  logic   [NUM_CORES-1:0] timeout_q;
  logic   [NUM_CORES-1:0] idle;
  logic   [NUM_CORES-1:0] quiet;
  logic   [NUM_CORES-1:0] vack_seen_q;
  logic   [NUM_CORES-1:0] acked;
  logic   [NUM_CORES-1:0] frozen;
  logic   [NUM_CORES-1:0] held;
  logic   [NUM_CORES-1:0] raise;
  logic   [NUM_CORES-1:0] lower;
  logic   [NUM_CORES-1:0] lower_rule;
  logic   [NUM_CORES-1:0] lower_pending;
  logic   [NUM_CORES-1:0] boot_issue;
  logic   [NUM_CORES-1:0] boot_done;
  vcode_t [NUM_CORES-1:0] code_high;

  // A timeout pulse freezes the core like the fault bit it sets
  assign frozen = core_fault_i | timeout_q;
  assign held   = core_fault_i | clk_timed_out_i;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      idle[core] = !pending[core] && !core_vack_i[core];
      acked[core] = pending[core] && core_vack_i[core];
      quiet[core] = !pending[core] && !vack_seen_q[core];
      lower_pending[core] = pending[core] && (req_code[core] < ack_code[core]);
      code_low[core] = pending[core] ? vcode_min(ack_code[core], req_code[core]) : ack_code[core];

      // Core code increase, under the acknowledged rail with no lower rail
      // request outstanding or issued
      raise[core] = act_i && idle[core] && target_valid[core] && !frozen[core] &&
          !fault_hold_i && (target_code[core] > ack_code[core]) &&
          fits_both(target_code[core], ack_room, ack_room_shadow, adopting_i) &&
          !rail_lower_pending_i && !rail_lower_i;

      // Core code decrease, once no ratio of the core is above its goal
      lower_rule[core] = idle[core] && target_valid[core] && !frozen[core] &&
          !clk_timed_out_i[core] && (target_code[core] < ack_code[core]) && within_goal[core];
      lower[core] = act_i && lower_rule[core];

      boot_issue[core] = (boot_safe_i || boot_final_i) && idle[core] && !boot_done[core] &&
          !frozen[core];

      // Ratio increase at the goal, legal at the acknowledged core code with
      // no lower core code request outstanding or issued. Rule 4 reads this
      // only where the rules act, so the decrease is taken without act_i.
      ratio_rise_ok_o[core] = target_valid[core] && !frozen[core] &&
          (target_code[core] <= ack_code[core]) && !lower_pending[core] && !lower_rule[core];

      // Adoption starts past a timed-out handshake, and switches once the
      // core is legal under both groups at its worst case. The switch reads
      // this only while adopting, where a core within its goal has its code
      // looked up for f. Each term comes from registers on its own, to keep
      // the switch short ahead of the rules it gates.
      adopt_free_o[core] = quiet[core] || timed_out[core];
      adopt_ready_o[core] = adopt_free_o[core] && target_at_frequency[core] && within_goal[core] &&
          (ack_code[core] >= target_code[core]) &&
          (!pending[core] || (req_code[core] >= target_code[core])) &&
          fits(code_high[core], ack_room) && fits(code_high[core], ack_room_shadow);
    end
  end

  // The adoption rules take the acknowledges of the cycle before, to keep
  // the input ports off the path to every issue. Reset takes them as high.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vack_seen_q <= '1;
    end else begin
      vack_seen_q <= core_vack_i;
    end
  end

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    vcode_t      ack_q;
    vcode_t      request_q;
    vcode_t      next_request;
    vcode_t      high_q;
    logic        pending_q;
    logic        expired_q;
    tick_count_t ticks_q;
    boot_count_t boot_q;
    logic        issue;
    logic        core_en;
    logic        core_clk;

    assign issue = boot_issue[core] || raise[core] || lower[core];
    assign next_request    = !boot_issue[core] ? target_code[core] :
        (boot_safe_i ? ResyncCoreVcode : BootVcode);
    assign counting[core] = pending_q && !core_vack_i[core] && !expired_q;
    assign expired[core] = counting[core] && tick && (ticks_q >= tick_limit);
    assign boot_done[core] = (boot_q == BootCountDone);
    assign core_en = issue || acked[core] || (counting[core] && tick) || boot_restart_i;

    mvp_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (core_en),
        .test_en_i(1'b0),
        .clk_o    (core_clk)
    );

    always_ff @(posedge core_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        ack_q     <= BootVcode;
        request_q <= BootVcode;
        high_q    <= BootVcode;
        pending_q <= 1'b0;
        expired_q <= 1'b0;
        ticks_q   <= '0;
        boot_q    <= '0;
      end else begin
        // Issue
        if (issue) begin
          pending_q <= 1'b1;
          ticks_q   <= '0;
          request_q <= next_request;
          high_q    <= vcode_max(ack_q, next_request);
        end

        // Acknowledge, or a tick while waiting
        if (acked[core]) begin
          pending_q <= 1'b0;
          ack_q     <= request_q;
          high_q    <= request_q;
          expired_q <= 1'b0;
          if (boot_safe_i || boot_final_i) begin
            boot_q <= boot_q + boot_count_t'(1);
          end
        end else if (expired[core]) begin
          expired_q <= 1'b1;
        end else if (counting[core] && tick) begin
          ticks_q <= ticks_q + tick_count_t'(1);
        end

        // Fresh count for the boot code
        if (boot_restart_i) begin
          boot_q <= '0;
        end
      end
    end

    // The higher of the acknowledged and requested code, kept in a register
    // of its own so that the rail target's maximum starts at a flop
    assign code_high[core] = high_q;
    assign ack_code[core]  = ack_q;
    assign req_code[core]  = request_q;
    assign pending[core]   = pending_q;
    assign timed_out[core] = expired_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q <= '0;
    end else if ((|expired) || (|timeout_q)) begin
      timeout_q <= expired;
    end
  end

  // ==========================================================================
  // Rail target
  // ==========================================================================
  // The largest core code target plus HEADROOM, raised to the higher code of
  // every core whose code cannot fall, and kept under VMAX. The maximum over
  // the cores and the target are registered one after the other. Decisions
  // skip the two cycles after a change, so they act on a target at most two
  // cycles old. That is safe because a rail decrease is checked again on
  // every core's present codes.
  vcode_t [NUM_CORES-1:0] rail_need;
  vcode_t                 top_code_d;
  vcode_t                 top_code_q;
  vcode_t                 held_top_d;
  vcode_t                 held_top_q;
  vcode_t                 top_code_last_q;
  vcode_t                 held_top_last_q;
  logic                   top_moved;
  need_t                  top_room;
  vcode_t                 rail_target_d;
  vcode_t                 rail_target_q;
  logic                   rail_target_load;
  logic                   rail_target_moved_q;
  logic                   top_last_clk;
  logic                   rail_target_clk;
  need_t                  held_room;

  // Both maxima are balanced trees of two-input maxima, with the leaves past
  // the last core at zero. A chain over sixteen cores misses the clock.
  localparam int unsigned TreeLeaves = 1 << $clog2(NUM_CORES);
  localparam int unsigned TreeNodes = 2 * TreeLeaves - 1;

  vcode_t [TreeNodes-1:0] need_tree;
  vcode_t [TreeNodes-1:0] held_tree;

  always_comb begin
    need_tree = '0;
    held_tree = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      rail_need[core] = held[core] ? vcode_max(target_code[core], code_high[core]) :
          target_code[core];
      need_tree[TreeLeaves-1+core] = rail_need[core];
      held_tree[TreeLeaves-1+core] = held[core] ? code_high[core] : '0;
    end
    for (int node = TreeLeaves - 2; node >= 0; node--) begin
      need_tree[node] = vcode_max(need_tree[2*node+1], need_tree[2*node+2]);
      held_tree[node] = vcode_max(held_tree[2*node+1], held_tree[2*node+2]);
    end
  end

  assign top_code_d = need_tree[0];
  assign held_top_d = held_tree[0];

  // The maxima load every cycle, and a change is found by comparing them
  // with their copies of the cycle before. A clock gate or a change flag
  // loaded from the compare in front of them misses the clock at 16 cores.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_code_q <= BootVcode;
      held_top_q <= '0;
    end else begin
      top_code_q <= top_code_d;
      held_top_q <= held_top_d;
    end
  end

  assign top_moved = (top_code_q != top_code_last_q) || (held_top_q != held_top_last_q);

  mvp_clock_gate u_top_last_gate (
      .clk_i    (clk_i),
      .en_i     (top_moved),
      .test_en_i(1'b0),
      .clk_o    (top_last_clk)
  );

  always_ff @(posedge top_last_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      top_code_last_q <= BootVcode;
      held_top_last_q <= '0;
    end else begin
      top_code_last_q <= top_code_q;
      held_top_last_q <= held_top_q;
    end
  end

  assign top_room         = need_t'(top_code_q) + need_t'(headroom);
  assign rail_target_d    = (top_room > need_t'(vmax_limit)) ? vmax_limit : top_room[VcodeW-1:0];
  assign rail_target_load = rail_target_d != rail_target_q;

  mvp_clock_gate u_rail_target_gate (
      .clk_i    (clk_i),
      .en_i     (rail_target_load),
      .test_en_i(1'b0),
      .clk_o    (rail_target_clk)
  );

  always_ff @(posedge rail_target_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_target_q <= BootRailVcode;
    end else begin
      rail_target_q <= rail_target_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_target_moved_q <= 1'b1;
    end else if (rail_target_load || rail_target_moved_q) begin
      rail_target_moved_q <= rail_target_load;
    end
  end

  // Every core's higher code plus HEADROOM fits under the target. A rail
  // decrease reads this only outside an adoption, with the active HEADROOM.
  need_t                 target_room;
  logic  [NUM_CORES-1:0] fits_target;

  assign target_room = need_t'(rail_target_q) - need_t'(vf_active_i.headroom);

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      fits_target[core] = fits(code_high[core], target_room);
    end
  end

  assign rail_target_o = rail_target_q;
  assign rail_target_steady_o = !top_moved && !rail_target_moved_q;
  assign rail_target_ok_o = (&target_valid) && rail_target_steady_o;
  assign rail_fit_o = &fits_target;

  // Floor from the cores whose code cannot fall, active HEADROOM
  assign held_room = need_t'(held_top_q) + need_t'(vf_active_i.headroom);
  assign held_floor_o = (held_top_q != '0) ? (held_room[VcodeW] ? '1 : held_room[VcodeW-1:0]) : '0;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign core_vcode_o = req_code;
  assign core_vreq_o = pending;
  assign core_timeout_o = timeout_q;
  assign goal_o = goal;
  assign idle_o = idle;
  assign boot_done_o = boot_done;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      core_vreg_status_o[core] = '{
          ack: ack_code[core],
          req: req_code[core],
          target: target_code[core],
          pending: pending[core],
          timed_out: timed_out[core]
      };
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_assert
    // Four-phase handshake
    `MVP_ASSERT(a_vreg_hold,
                core_vreq_o[core] && !core_vack_i[core] |=> core_vreq_o[core] && $stable(
                    core_vcode_o[core]
                ),
                clk_i, rst_ni)
    `MVP_ASSERT(a_vreg_drop, core_vreq_o[core] && core_vack_i[core] |=> !core_vreq_o[core], clk_i,
                rst_ni)
    `MVP_ASSERT(a_vreg_wait, !core_vreq_o[core] && core_vack_i[core] |=> !core_vreq_o[core], clk_i,
                rst_ni)

    // The kept higher code follows the handshake
    `MVP_ASSERT(a_vreg_high, code_high[core] == (pending[core] ? vcode_max(
                ack_code[core], req_code[core]) : ack_code[core]), clk_i, rst_ni)

    // No request from a frozen core, and no core code rise under a rail fault
    `MVP_ASSERT(a_vreg_frozen, frozen[core] && !core_vreq_o[core] |=> !core_vreq_o[core], clk_i,
                rst_ni)
    `MVP_ASSERT(a_vreg_fault,
                fault_hold_i && !core_vreq_o[core] |=>
                !core_vreq_o[core] || (core_vcode_o[core] < ack_code[core]) || boot_safe_i ||
                boot_final_i,
                clk_i, rst_ni)
  end
`endif

  // ==========================================================================
  // Cover points
  // ==========================================================================
`ifndef SYNTHESIS
  // Timeouts, late acknowledges, the frozen core's limit and decreases
  `MVP_COVER(c_vreg_timeout, |core_timeout_o, clk_i, rst_ni)
  `MVP_COVER(c_vreg_late_ack, |(acked & timed_out), clk_i, rst_ni)
  `MVP_COVER(c_vreg_limit_step, |limit_step, clk_i, rst_ni)
  `MVP_COVER(c_vreg_adopt_past_timeout, adopting_i && (|(pending & timed_out)), clk_i, rst_ni)
  `MVP_COVER(c_vreg_lower_after_cut, |(lower & ~pending), clk_i, rst_ni)

  // Both core code rules, and a core code raised to cover both groups
  `MVP_COVER(c_vreg_code_raise, |raise, clk_i, rst_ni)
  `MVP_COVER(c_vreg_code_lower, |lower, clk_i, rst_ni)
  `MVP_COVER(c_vreg_adopt_raise, adopting_i && (|raise), clk_i, rst_ni)
`endif

endmodule
