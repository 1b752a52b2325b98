// ============================================================================
// mvp_dvfs_seq.sv : rail and ratio handshake sequencer
// ============================================================================

module mvp_dvfs_seq
  import mvp_pkg::*;
#(
    parameter int unsigned NUM_CORES = 16
) (
    input  logic                        clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        boundary_i,
    input  logic                        auto_mode_i,
    input  logic        [         15:0] reg_timeout_i,
    input  logic        [         15:0] clk_timeout_i,
    input  logic                        reg_fault_i,
    input  vf_group_t                   vf_active_i,
    // The adoption cap reads the shadow table, guard band and voltage cap,
    // not its minimum ratio
    /* verilator lint_off UNUSEDSIGNAL */
    input  vf_group_t                   vf_shadow_i,
    /* verilator lint_on UNUSEDSIGNAL */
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
    output logic                        reg_timeout_o,
    output logic                        clk_timeout_o,
    output rail_dvfs_t                  rail_status_o,
    output core_dvfs_t  [NUM_CORES-1:0] core_status_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Local types and constants
  // ==========================================================================
  localparam int unsigned NeedW = VcodeW + 1;
  localparam int unsigned TimerW = 16;
  localparam int unsigned GroupSize = 4;
  localparam int unsigned TreeWidth = 4;
  localparam int unsigned PaddedCores = TreeWidth * GroupSize;
  localparam int unsigned BootHandshakes = 2;
  localparam int unsigned BootCountW = 2;

  // Every decision waits out the hold, so it must cover the longest path from
  // the table to a decision input: legal bits, RMAX, clamped target, lookup,
  // group maximum and rail target are six registers in a row.
  localparam int unsigned HoldCycles = 8;
  localparam int unsigned HoldW = 4;

  typedef logic [NeedW-1:0] need_t;
  typedef logic [NumRatios-1:0] ratio_mask_t;
  typedef logic [TimerW-1:0] timer_t;
  typedef logic [HoldW-1:0] hold_t;
  typedef logic [BootCountW-1:0] boot_count_t;

  typedef enum logic [2:0] {
    BootWaitIdle = 3'd0,
    BootRailSafe = 3'd1,
    BootCores    = 3'd2,
    BootRail     = 3'd3,
    BootRun      = 3'd4
  } boot_state_e;

  if ((NUM_CORES < 2) || (NUM_CORES > PaddedCores)) begin : g_num_cores_check
    $error("mvp_dvfs_seq: NUM_CORES must be 2 to %0d", PaddedCores);
  end

  localparam boot_count_t BootCountDone = boot_count_t'(BootHandshakes);
  localparam hold_t HoldLoad = hold_t'(HoldCycles);

  // Table code plus guard band of one ratio
  function automatic need_t need_of(input vf_table_t codes, input vcode_t guard,
                                    input ratio_t ratio);
    return need_t'(codes[ratio]) + need_t'(guard);
  endfunction

  function automatic vcode_t saturate_code(input need_t need);
    return need[VcodeW] ? '1 : need[VcodeW-1:0];
  endfunction

  // Highest set bit of a mask that is a prefix of ones, by binary search
  function automatic ratio_t prefix_top(input ratio_mask_t mask);
    ratio_t index;
    index = '0;
    for (int bit_pos = RatioW - 1; bit_pos >= 0; bit_pos--) begin
      index[bit_pos] = 1'b1;
      if (!mask[index]) begin
        index[bit_pos] = 1'b0;
      end
    end
    return index;
  endfunction

  // ==========================================================================
  // Sequencer state
  // ==========================================================================
  boot_state_e                 boot_state_q;
  boot_state_e                 boot_state_d;
  logic                        boot_done;
  hold_t                       hold_q;
  hold_t                       hold_d;
  logic                        refresh;
  logic                        adopting_q;
  logic                        adopting_d;
  logic                        adopt_start;
  logic                        adopt_done;
  logic                        vf_adopt_q;
  logic                        table_update;
  logic                        act;
  logic                        fault_hold;

  // Per core
  ratio_t      [NUM_CORES-1:0] core_ack_q;
  ratio_t      [NUM_CORES-1:0] ratio_q;
  logic        [NUM_CORES-1:0] ratio_req_q;
  need_t       [NUM_CORES-1:0] need_ack_q;
  need_t       [NUM_CORES-1:0] need_req_q;
  timer_t      [NUM_CORES-1:0] core_timer_q;
  logic        [NUM_CORES-1:0] timed_out_q;
  boot_count_t [NUM_CORES-1:0] core_boot_q;
  logic        [NUM_CORES-1:0] core_idle;
  logic        [NUM_CORES-1:0] core_acked;
  logic        [NUM_CORES-1:0] core_lower;
  logic        [NUM_CORES-1:0] core_raise;
  logic        [NUM_CORES-1:0] core_boot_issue;
  logic        [NUM_CORES-1:0] core_fit;
  logic        [NUM_CORES-1:0] core_capped;
  logic        [NUM_CORES-1:0] core_expired;
  logic                        clk_timeout_q;

  // Rail
  vcode_t                      rail_ack_q;
  vcode_t                      rail_code_q;
  logic                        rail_req_q;
  timer_t                      rail_timer_q;
  logic                        rail_reported_q;
  boot_count_t                 rail_boot_q;
  logic                        rail_idle;
  logic                        rail_acked;
  logic                        rail_lower_pending;
  logic                        rail_raise;
  logic                        rail_lower;
  logic                        rail_boot_step;
  logic                        rail_boot_issue;
  logic                        rail_expired;
  logic                        reg_timeout_q;

  // ==========================================================================
  // Table limits
  // ==========================================================================
  // RMAX under the active table, and the adoption cap over both tables. The
  // tables only change through adoption or reset, so these stages load only
  // during boot, adoption and the hold after them.
  ratio_mask_t                 vmax_legal_d;
  ratio_mask_t                 vmax_legal_q;
  ratio_mask_t                 cap_legal_d;
  ratio_mask_t                 cap_legal_q;
  ratio_t                      rmax_q;
  ratio_t                      rcap_q;
  logic                        cap_none_q;
  ratio_t                      cap_bound;
  vcode_t                      vmax_low;
  need_t                       vmax_room;
  need_t                       cap_room_active;
  need_t                       cap_room_shadow;

  assign table_update = (boot_state_q != BootRun) || (hold_q != '0) || adopting_q;
  assign vmax_low = (vf_shadow_i.vmax < vf_active_i.vmax) ? vf_shadow_i.vmax : vf_active_i.vmax;

  // A code fits when it is at or below the cap less the guard band. The
  // difference is taken once, with its borrow in the top bit, so that a guard
  // above the cap leaves no room at all.
  assign vmax_room = need_t'(vf_active_i.vmax) - need_t'(vf_active_i.guard);
  assign cap_room_active = need_t'(vmax_low) - need_t'(vf_active_i.guard);
  assign cap_room_shadow = need_t'(vmax_low) - need_t'(vf_shadow_i.guard);

  always_comb begin
    for (int r = 0; r < NumRatios; r++) begin
      vmax_legal_d[r] = !vmax_room[VcodeW] && (vf_active_i.codes[r] <= vmax_room[VcodeW-1:0]);
      cap_legal_d[r] = !cap_room_active[VcodeW] && !cap_room_shadow[VcodeW] &&
          (vf_active_i.codes[r] <= cap_room_active[VcodeW-1:0]) &&
          (vf_shadow_i.codes[r] <= cap_room_shadow[VcodeW-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vmax_legal_q <= '0;
      cap_legal_q  <= '0;
      rmax_q       <= BootRatio;
      rcap_q       <= BootRatio;
      cap_none_q   <= 1'b0;
    end else if (table_update) begin
      vmax_legal_q <= vmax_legal_d;
      cap_legal_q  <= cap_legal_d;
      rmax_q       <= prefix_top(vmax_legal_q);
      rcap_q       <= prefix_top(cap_legal_q);
      cap_none_q   <= !cap_legal_q[0];
    end
  end

  assign cap_bound = cap_none_q ? '0 : rcap_q;

  // ==========================================================================
  // Targets
  // ==========================================================================
  ratio_t [NUM_CORES-1:0] auto_q;
  ratio_t [NUM_CORES-1:0] target_d;
  ratio_t [NUM_CORES-1:0] target_q;
  ratio_t [NUM_CORES-1:0] lookup_ratio;
  need_t  [NUM_CORES-1:0] lookup_need;
  ratio_t [NUM_CORES-1:0] goal_ratio_q;
  need_t  [NUM_CORES-1:0] goal_need_q;
  logic   [NUM_CORES-1:0] target_moved_q;
  logic   [NUM_CORES-1:0] goal_load;
  logic                   goal_moved_q;

  // Allocator targets
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      auto_q <= {NUM_CORES{RatioMinReset}};
    end else if (auto_target_valid_i) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        auto_q[core] <= auto_target_i.ratio[core];
      end
    end
  end

  // Clamp, and cap while adopting
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      target_d[core] = auto_mode_i ? auto_q[core] : sw_target_i[core];
      if (target_d[core] > rmax_q) begin
        target_d[core] = rmax_q;
      end
      if (target_d[core] < vf_active_i.ratio_min) begin
        target_d[core] = vf_active_i.ratio_min;
      end
      if (adopting_q && (target_d[core] > cap_bound)) begin
        target_d[core] = cap_bound;
      end
    end
  end

  // The first hold cycle borrows the lookup to rebuild every core's needs
  // under the table now active.
  assign refresh = (hold_q == HoldLoad);

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      lookup_ratio[core] = refresh ? core_ack_q[core] : target_q[core];
      lookup_need[core]  = need_of(vf_active_i.codes, vf_active_i.guard, lookup_ratio[core]);
    end
  end

  // A goal follows its target, and the table during boot, adoption and hold
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      goal_load[core] = !refresh && (target_moved_q[core] || table_update);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q       <= {NUM_CORES{BootRatio}};
      goal_ratio_q   <= {NUM_CORES{BootRatio}};
      goal_need_q    <= {NUM_CORES{need_t'(BootVcode)}};
      goal_moved_q   <= 1'b0;
      target_moved_q <= '0;
    end else begin
      goal_moved_q <= |goal_load;
      for (int core = 0; core < NUM_CORES; core++) begin
        target_moved_q[core] <= (target_d[core] != target_q[core]);
        if (target_d[core] != target_q[core]) begin
          target_q[core] <= target_d[core];
        end
        if (goal_load[core]) begin
          goal_ratio_q[core] <= target_q[core];
          goal_need_q[core]  <= lookup_need[core];
        end
      end
    end
  end

  // ==========================================================================
  // Rail target
  // ==========================================================================
  // Maxima over the cores in two registered stages of four-input trees
  need_t  [PaddedCores-1:0] goal_padded;
  need_t  [  TreeWidth-1:0] group_need_d;
  need_t  [  TreeWidth-1:0] group_need_q;
  need_t                    rail_need;
  vcode_t                   rail_target_d;
  vcode_t                   rail_target_q;
  ratio_t [PaddedCores-1:0] ack_padded;
  ratio_t [  TreeWidth-1:0] group_ack_d;
  ratio_t [  TreeWidth-1:0] group_ack_q;
  ratio_t                   max_ack_d;
  ratio_t                   max_ack_q;
  logic                     group_moved_q;
  ratio_t                   cap_top_d;
  ratio_t                   cap_top_q;
  need_t                    adopt_need_old;
  need_t                    adopt_need_new;
  vcode_t                   adopt_code_d;
  vcode_t                   adopt_code_q;

  function automatic need_t need_max4(input need_t a, input need_t b, input need_t c,
                                      input need_t d);
    need_t ab;
    need_t cd;
    ab = (a > b) ? a : b;
    cd = (c > d) ? c : d;
    return (ab > cd) ? ab : cd;
  endfunction

  function automatic ratio_t ratio_max4(input ratio_t a, input ratio_t b, input ratio_t c,
                                        input ratio_t d);
    ratio_t ab;
    ratio_t cd;
    ab = (a > b) ? a : b;
    cd = (c > d) ? c : d;
    return (ab > cd) ? ab : cd;
  endfunction

  always_comb begin
    goal_padded = '0;
    ack_padded  = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      goal_padded[core] = goal_need_q[core];
      ack_padded[core]  = core_ack_q[core];
    end
    for (int group = 0; group < TreeWidth; group++) begin
      group_need_d[group] = need_max4(
        goal_padded[GroupSize*group],
        goal_padded[GroupSize*group+1],
        goal_padded[GroupSize*group+2],
        goal_padded[GroupSize*group+3]
      );
      group_ack_d[group] = ratio_max4(
        ack_padded[GroupSize*group],
        ack_padded[GroupSize*group+1],
        ack_padded[GroupSize*group+2],
        ack_padded[GroupSize*group+3]
      );
    end
    rail_need = need_max4(group_need_q[0], group_need_q[1], group_need_q[2], group_need_q[3]);
    max_ack_d = ratio_max4(group_ack_q[0], group_ack_q[1], group_ack_q[2], group_ack_q[3]);
    rail_target_d = adopting_q ? adopt_code_q : saturate_code(rail_need);
  end

  // Adoption need: the largest need over the cores' caps. Ratios only fall
  // while adopting, so a stale maximum acknowledged ratio errs high.
  always_comb begin
    cap_top_d = (max_ack_q < rcap_q) ? max_ack_q : rcap_q;
    if (cap_none_q) begin
      cap_top_d = '0;
    end
    adopt_need_old = need_of(vf_active_i.codes, vf_active_i.guard, cap_top_q);
    adopt_need_new = need_of(vf_shadow_i.codes, vf_shadow_i.guard, cap_top_q);
    adopt_code_d =
        saturate_code((adopt_need_old > adopt_need_new) ? adopt_need_old : adopt_need_new);
  end

  // Each stage loads in the cycle after the stage before it moved
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_need_q  <= {TreeWidth{need_t'(BootVcode)}};
      group_moved_q <= 1'b0;
      rail_target_q <= BootVcode;
    end else begin
      group_moved_q <= goal_moved_q;
      if (goal_moved_q) begin
        group_need_q <= group_need_d;
      end
      if (group_moved_q || table_update) begin
        rail_target_q <= rail_target_d;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_ack_q  <= {TreeWidth{BootRatio}};
      max_ack_q    <= BootRatio;
      cap_top_q    <= BootRatio;
      adopt_code_q <= BootVcode;
    end else if (table_update) begin
      group_ack_q  <= group_ack_d;
      max_ack_q    <= max_ack_d;
      cap_top_q    <= cap_top_d;
      adopt_code_q <= adopt_code_d;
    end
  end

  // ==========================================================================
  // Rules
  // ==========================================================================
  // A timeout pulse blocks like the fault bit it sets one cycle later
  assign fault_hold = reg_fault_i || reg_timeout_q;
  assign boot_done = (boot_state_q == BootRun);
  assign act = boot_done && (hold_q == '0) && !vf_adopt_q && !adopt_start && !adopt_done;

  assign rail_idle = !rail_req_q && !rail_ack_i;
  assign rail_acked = rail_req_q && rail_ack_i;
  assign rail_lower_pending = rail_req_q && (rail_code_q < rail_ack_q);

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      core_idle[core] = !ratio_req_q[core] && !ratio_ack_i[core];
      core_acked[core] = ratio_req_q[core] && ratio_ack_i[core];

      // Rule 1, and the caps while adopting
      core_lower[core] = act && core_idle[core] && (goal_ratio_q[core] < core_ack_q[core]);

      // Rule 3
      core_raise[core] = act && core_idle[core] && !adopting_q && !fault_hold &&
          !rail_lower_pending && (goal_ratio_q[core] > core_ack_q[core]) &&
          (goal_need_q[core] <= need_t'(rail_ack_q));

      core_boot_issue[core] = (boot_state_q == BootCores) && core_idle[core] &&
          (core_boot_q[core] != BootCountDone);

      // Every ratio the core may run at, and its target, fit the rail target
      core_fit[core] = (need_ack_q[core] <= need_t'(rail_target_q)) &&
          (need_req_q[core] <= need_t'(rail_target_q)) &&
          (goal_need_q[core] <= need_t'(rail_target_q));

      core_capped[core] = core_idle[core] && (core_ack_q[core] <= cap_bound);
    end
  end

  // Rule 2. The lower code also covers every core's goal, so a rise decided
  // in the same cycle is legal at it.
  assign rail_raise = act && !fault_hold && rail_idle && (rail_target_q > rail_ack_q);
  assign rail_lower = act && !fault_hold && !adopting_q && rail_idle &&
      (rail_target_q < rail_ack_q) && (&core_fit) && !(|timed_out_q);

  assign rail_boot_step = (boot_state_q == BootRailSafe) || (boot_state_q == BootRail);
  assign rail_boot_issue = rail_boot_step && rail_idle && !fault_hold &&
      (rail_boot_q != BootCountDone);

  // ==========================================================================
  // Ratio handshakes
  // ==========================================================================
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      core_expired[core] = ratio_req_q[core] && !ratio_ack_i[core] && !timed_out_q[core] &&
          (clk_timeout_i != '0) &&
          ({1'b0, core_timer_q[core]} + (TimerW + 1)'(1) >= {1'b0, clk_timeout_i});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_ack_q    <= {NUM_CORES{BootRatio}};
      ratio_q       <= {NUM_CORES{BootRatio}};
      ratio_req_q   <= '0;
      need_ack_q    <= {NUM_CORES{need_t'(BootVcode)}};
      need_req_q    <= {NUM_CORES{need_t'(BootVcode)}};
      core_timer_q  <= '0;
      timed_out_q   <= '0;
      core_boot_q   <= '0;
      clk_timeout_q <= 1'b0;
    end else begin
      clk_timeout_q <= |core_expired;
      for (int core = 0; core < NUM_CORES; core++) begin
        // Issue
        if (core_boot_issue[core]) begin
          ratio_req_q[core]  <= 1'b1;
          ratio_q[core]      <= BootRatio;
          core_timer_q[core] <= '0;
        end else if (core_lower[core] || core_raise[core]) begin
          ratio_req_q[core]  <= 1'b1;
          ratio_q[core]      <= goal_ratio_q[core];
          need_req_q[core]   <= goal_need_q[core];
          core_timer_q[core] <= '0;
        end

        // Acknowledge
        if (core_acked[core]) begin
          ratio_req_q[core] <= 1'b0;
          core_ack_q[core]  <= ratio_q[core];
          need_ack_q[core]  <= need_req_q[core];
          timed_out_q[core] <= 1'b0;
          if (boot_state_q == BootCores) begin
            core_boot_q[core] <= core_boot_q[core] + boot_count_t'(1);
          end
        end else if (ratio_req_q[core] && !timed_out_q[core]) begin
          if (core_timer_q[core] != '1) begin
            core_timer_q[core] <= core_timer_q[core] + timer_t'(1);
          end
          if (core_expired[core]) begin
            timed_out_q[core] <= 1'b1;
          end
        end

        // Needs under a new table or the boot state, every core idle
        if (refresh) begin
          need_ack_q[core] <= lookup_need[core];
          need_req_q[core] <= lookup_need[core];
        end
      end
    end
  end

  // ==========================================================================
  // Rail handshake
  // ==========================================================================
  assign rail_expired = rail_req_q && !rail_ack_i && !rail_reported_q && (reg_timeout_i != '0) &&
      ({1'b0, rail_timer_q} + (TimerW + 1)'(1) >= {1'b0, reg_timeout_i});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_ack_q      <= BootVcode;
      rail_code_q     <= BootVcode;
      rail_req_q      <= 1'b0;
      rail_timer_q    <= '0;
      rail_reported_q <= 1'b0;
      rail_boot_q     <= '0;
      reg_timeout_q   <= 1'b0;
    end else begin
      reg_timeout_q <= rail_expired;

      // Issue
      if (rail_boot_issue) begin
        rail_req_q      <= 1'b1;
        rail_code_q     <= (boot_state_q == BootRailSafe) ? VmaxReset : BootVcode;
        rail_timer_q    <= '0;
        rail_reported_q <= 1'b0;
      end else if (rail_raise || rail_lower) begin
        rail_req_q      <= 1'b1;
        rail_code_q     <= rail_target_q;
        rail_timer_q    <= '0;
        rail_reported_q <= 1'b0;
      end

      // Acknowledge
      if (rail_acked) begin
        rail_req_q <= 1'b0;
        rail_ack_q <= rail_code_q;
        if (rail_boot_step) begin
          rail_boot_q <= rail_boot_q + boot_count_t'(1);
        end
      end else if (rail_req_q && !rail_reported_q) begin
        if (rail_timer_q != '1) begin
          rail_timer_q <= rail_timer_q + timer_t'(1);
        end
        if (rail_expired) begin
          rail_reported_q <= 1'b1;
        end
      end

      // Fresh count for the boot code
      if ((boot_state_q == BootRailSafe) && (boot_state_d == BootCores)) begin
        rail_boot_q <= '0;
      end
    end
  end

  // ==========================================================================
  // Resynchronization, adoption and hold
  // ==========================================================================
  // Rail to the reset VMAX, every core to the boot ratio, then the rail to the
  // boot code, each step as two handshakes of which the first is not trusted
  always_comb begin
    boot_state_d = boot_state_q;
    unique case (boot_state_q)
      BootWaitIdle: begin
        if (!(|ratio_ack_i) && !rail_ack_i) begin
          boot_state_d = BootRailSafe;
        end
      end
      BootRailSafe: begin
        if (rail_idle && (rail_boot_q == BootCountDone)) begin
          boot_state_d = BootCores;
        end
      end
      BootCores: begin
        if ((&core_idle) && (core_boot_q == {NUM_CORES{BootCountDone}})) begin
          boot_state_d = BootRail;
        end
      end
      BootRail: begin
        if (rail_idle && (rail_boot_q == BootCountDone)) begin
          boot_state_d = BootRun;
        end
      end
      default: boot_state_d = boot_state_q;
    endcase
  end

  assign adopt_start = boundary_i && vf_pending_i && boot_done && !adopting_q && !vf_adopt_q &&
      (&core_idle) && rail_idle;

  assign adopt_done = adopting_q && (hold_q == '0) && !vf_adopt_q && (&core_capped) && rail_idle &&
      (rail_ack_q >= rail_target_q);

  always_comb begin
    adopting_d = adopting_q;
    if (adopt_start) begin
      adopting_d = 1'b1;
    end else if (vf_adopt_q) begin
      adopting_d = 1'b0;
    end

    hold_d = (hold_q != '0) ? hold_q - hold_t'(1) : hold_q;
    if (adopt_start || vf_adopt_q || ((boot_state_q == BootRail) && (boot_state_d == BootRun))) begin
      hold_d = HoldLoad;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_state_q <= BootWaitIdle;
      adopting_q   <= 1'b0;
      vf_adopt_q   <= 1'b0;
      hold_q       <= '0;
    end else begin
      boot_state_q <= boot_state_d;
      adopting_q   <= adopting_d;
      vf_adopt_q   <= adopt_done;
      if (hold_d != hold_q) begin
        hold_q <= hold_d;
      end
    end
  end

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
          target: rail_target_q,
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
  vcode_t rail_voltage;

  assign rail_voltage = rail_lower_pending ? rail_code_q : rail_ack_q;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_assert
    ratio_t frequency;
    need_t  frequency_need;

    assign frequency = (ratio_q[core] > core_ack_q[core]) ? ratio_q[core] : core_ack_q[core];
    assign frequency_need = need_of(vf_active_i.codes, vf_active_i.guard, frequency);

    // Frequency and voltage invariant
    `MVP_ASSERT(a_freq_legal, boot_done |-> (frequency_need <= need_t'(rail_voltage)), clk_i,
                rst_ni)

    // Four-phase handshake
    `MVP_ASSERT(
        a_ratio_hold,
        ratio_req_o[core] && !ratio_ack_i[core] |=> ratio_req_o[core] && $stable(ratio_o[core]),
        clk_i, rst_ni)
    `MVP_ASSERT(a_ratio_drop, ratio_req_o[core] && ratio_ack_i[core] |=> !ratio_req_o[core], clk_i,
                rst_ni)
    `MVP_ASSERT(a_ratio_wait, !ratio_req_o[core] && ratio_ack_i[core] |=> !ratio_req_o[core], clk_i,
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

  `MVP_ASSERT(a_rail_hold, rail_req_o && !rail_ack_i |=> rail_req_o && $stable(rail_vcode_o),
              clk_i, rst_ni)
  `MVP_ASSERT(a_rail_drop, rail_req_o && rail_ack_i |=> !rail_req_o, clk_i, rst_ni)
  `MVP_ASSERT(a_rail_wait, !rail_req_o && rail_ack_i |=> !rail_req_o, clk_i, rst_ni)
  `MVP_ASSERT(a_rail_fault, reg_fault_i && !rail_req_o |=> !rail_req_o, clk_i, rst_ni)
  `MVP_ASSERT(a_rail_adopt,
              adopting_q && !rail_req_o |=> !rail_req_o || (rail_vcode_o > rail_ack_q), clk_i,
              rst_ni)

  // Tables are non-decreasing, so the legal ratios form a prefix
  `MVP_ASSERT(
      a_vmax_prefix,
      boot_done && (hold_q == '0) |-> ((vmax_legal_q & (vmax_legal_q + ratio_mask_t'(1))) == '0),
      clk_i, rst_ni)
  `MVP_ASSERT(a_adopt_pulse, vf_adopt_o |=> !vf_adopt_o, clk_i, rst_ni)
`endif

endmodule
