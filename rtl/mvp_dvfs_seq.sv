// ============================================================================
// mvp_dvfs_seq.sv : rail and ratio handshake sequencer
// ============================================================================

module mvp_dvfs_seq
  import mvp_pkg::*;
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

  // ==========================================================================
  // Local types and constants
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned TimerW         = 16;
  localparam int unsigned BootHandshakes = 2;
  localparam int unsigned BootCountW     = 2;
  // verilog_format: on

  // Clock timeouts count ticks of 2^shift cycles, with 64 to 128 ticks in a
  // timeout of 128 cycles or more
  // verilog_format: off
  localparam int unsigned TickCountW       = 8;
  localparam int unsigned TickShiftW       = 4;
  localparam int unsigned TicksPerTimeoutW = 6;
  localparam int unsigned PrescaleW        = TimerW - TicksPerTimeoutW - 1;
  // verilog_format: on

  // Rail floor sums, and the code they saturate at
  // verilog_format: off
  localparam int unsigned FloorW  = VcodeW + 2;
  localparam vcode_t      VmaxMax = '1;
  // verilog_format: on

  // Stages from the table limits to the rail target: clamped target, goal,
  // highest ratio over the cores and rail target
  localparam int unsigned TargetStages = 4;

  // verilog_format: off
  typedef logic [TimerW-1:0]     timer_t;
  typedef logic [TickCountW-1:0] tick_count_t;
  typedef logic [TickShiftW-1:0] tick_shift_t;
  typedef logic [PrescaleW-1:0]  prescale_t;
  typedef logic [BootCountW-1:0] boot_count_t;
  typedef logic [FloorW-1:0]     floor_t;
  // verilog_format: on

  typedef enum logic [2:0] {
    BootWaitIdle = 3'd0,
    BootRailSafe = 3'd1,
    BootCores    = 3'd2,
    BootRail     = 3'd3,
    BootRun      = 3'd4,
    BootVregSafe = 3'd5,
    BootVregBoot = 3'd6
  } boot_state_e;

  if ((NUM_CORES < 2) || (NUM_CORES > MaxCores)) begin : g_num_cores_check
    $error("mvp_dvfs_seq: NUM_CORES must be 2 to %0d", MaxCores);
  end

  localparam boot_count_t BootCountDone = boot_count_t'(BootHandshakes);

  // Order of the boot steps, and 7 for a code that is never reached
  typedef logic [2:0] boot_rank_t;

  // verilog_format: off
  localparam boot_rank_t RankVregSafe = 3'd2;
  localparam boot_rank_t RankCores    = 3'd3;
  localparam boot_rank_t RankVregBoot = 3'd4;
  localparam boot_rank_t RankRun      = 3'd6;
  // verilog_format: on

  function automatic boot_rank_t rank_of(input boot_state_e state);
    unique case (state)
      BootWaitIdle: return 3'd0;
      BootRailSafe: return 3'd1;
      BootVregSafe: return RankVregSafe;
      BootCores:    return RankCores;
      BootVregBoot: return RankVregBoot;
      BootRail:     return 3'd5;
      BootRun:      return RankRun;
      default:      return 3'd7;
    endcase
  endfunction

  // Rail boot code, raised by HEADROOM with per-core rails
  localparam vcode_t RailBootVcode = boot_rail_vcode(CORE_RAIL_EN);

  // Position of the highest set bit
  function automatic tick_shift_t top_bit(input timer_t value);
    tick_shift_t position;
    position = '0;
    for (int bit_pos = 0; bit_pos < TimerW; bit_pos++) begin
      if (value[bit_pos]) begin
        position = tick_shift_t'(bit_pos);
      end
    end
    return position;
  endfunction

  // ==========================================================================
  // Sequencer state
  // ==========================================================================
  boot_state_e                 boot_state_q;
  boot_state_e                 boot_state_d;
  logic                        boot_done;
  logic                        adopting_q;
  logic                        adopting_d;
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
  logic        [NUM_CORES-1:0] core_idle;
  logic        [NUM_CORES-1:0] core_acked;
  logic        [NUM_CORES-1:0] core_lower;
  logic        [NUM_CORES-1:0] core_raise;
  logic        [NUM_CORES-1:0] core_boot_issue;
  logic        [NUM_CORES-1:0] core_fit;
  logic        [NUM_CORES-1:0] core_capped;
  logic        [NUM_CORES-1:0] core_capped_worst;
  logic        [NUM_CORES-1:0] core_counting;
  logic        [NUM_CORES-1:0] core_expired;
  logic        [NUM_CORES-1:0] core_boot_done;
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
  logic                        rail_boot_restart;
  logic                        rail_expired;
  logic                        rail_en;
  logic                        rail_clk;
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

  assign settled            = stage_valid_q[TargetStages-1] && limits_valid;

  // ==========================================================================
  // Rules
  // ==========================================================================
  // A timeout pulse blocks like the fault bit it sets one cycle later
  assign fault_hold         = reg_fault_i || reg_timeout_q;
  assign boot_done          = (boot_state_q == BootRun);
  assign act                = boot_done && settled && !vf_adopt_q && !adopt_start && !adopt_done;

  assign rail_idle          = !rail_req_q && !rail_ack_i;
  assign rail_acked         = rail_req_q && rail_ack_i;
  assign rail_lower_pending = rail_req_q && (rail_code_q < rail_ack_q);

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      core_idle[core]  = !ratio_req_q[core] && !ratio_ack_i[core];
      core_acked[core] = ratio_req_q[core] && ratio_ack_i[core];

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

      core_capped[core] = core_idle[core] && (core_ack_q[core] <= cap);

      // A timed-out clock handshake is taken at its higher ratio
      core_capped_worst[core] = (core_idle[core] || timed_out_q[core]) &&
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

  // ==========================================================================
  // Clock timeouts
  // ==========================================================================
  // One prescaler serves every core. It runs while any core counts, and each
  // core counts the ticks since its rise. The request times out at the first
  // tick at which that count has reached the whole ticks in CLK_TIMEOUT - 1
  // cycles, the first at which it has been up for CLK_TIMEOUT cycles whatever
  // the tick phase was at its rise, so the timeout is seen up to two ticks
  // late. The prescaler starts on a tick, so a lone request is less than one
  // tick late. The limit follows the present CLK_TIMEOUT, so a write applies
  // to a request that is already waiting.
  tick_shift_t tick_shift;
  prescale_t   tick_mask;
  tick_count_t tick_limit;
  prescale_t   prescale_q;
  logic        prescale_run;
  logic        prescale_clk;
  logic        tick;

  always_comb begin
    tick_shift = top_bit(clk_timeout_i);
    tick_shift = (tick_shift > tick_shift_t'(TicksPerTimeoutW)) ?
        tick_shift - tick_shift_t'(TicksPerTimeoutW) : '0;
    tick_mask = ~(prescale_t'('1) << tick_shift);
    // Ticks in CLK_TIMEOUT - 1 cycles, rounded up
    tick_limit = tick_count_t'(({1'b0, clk_timeout_i} - (TimerW + 1)'(1) +
                                (TimerW + 1)'(tick_mask)) >> tick_shift);
  end

  assign prescale_run = (clk_timeout_i != '0) && (|core_counting);
  assign tick         = prescale_run && ((prescale_q & tick_mask) == '0);

  mvp_clock_gate u_prescale_gate (
      .clk_i    (clk_i),
      .en_i     (prescale_run || (prescale_q != '0)),
      .test_en_i(1'b0),
      .clk_o    (prescale_clk)
  );

  always_ff @(posedge prescale_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q <= '0;
    end else begin
      prescale_q <= prescale_run ? prescale_q + prescale_t'(1) : '0;
    end
  end

  // ==========================================================================
  // Ratio handshakes
  // ==========================================================================
  // Each core's handshake state sits behind its own clock gate, which opens
  // only on an issue, an acknowledge, a boot step or a tick while counting
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    ratio_t      ack_q;
    ratio_t      request_q;
    logic        pending_q;
    logic        expired_q;
    tick_count_t ticks_q;
    boot_count_t boot_q;
    logic        issue;
    logic        core_en;
    logic        core_clk;

    assign issue                = core_boot_issue[core] || core_lower[core] || core_raise[core];
    assign core_counting[core]  = ratio_req_q[core] && !ratio_ack_i[core] && !timed_out_q[core];
    assign core_expired[core]   = core_counting[core] && tick && (ticks_q >= tick_limit);
    assign core_boot_done[core] = (boot_q == BootCountDone);
    assign core_en              = issue || core_acked[core] || (core_counting[core] && tick);

    mvp_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (core_en),
        .test_en_i(1'b0),
        .clk_o    (core_clk)
    );

    always_ff @(posedge core_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        ack_q     <= BootRatio;
        request_q <= BootRatio;
        pending_q <= 1'b0;
        expired_q <= 1'b0;
        ticks_q   <= '0;
        boot_q    <= '0;
      end else begin
        // Issue
        if (issue) begin
          pending_q <= 1'b1;
          request_q <= core_boot_issue[core] ? BootRatio : rule_goal[core];
          ticks_q   <= '0;
        end

        // Acknowledge, or a tick while waiting
        if (core_acked[core]) begin
          pending_q <= 1'b0;
          ack_q     <= request_q;
          expired_q <= 1'b0;
          if (boot_state_q == BootCores) begin
            boot_q <= boot_q + boot_count_t'(1);
          end
        end else if (core_expired[core]) begin
          expired_q <= 1'b1;
        end else if (core_counting[core] && tick) begin
          ticks_q <= ticks_q + tick_count_t'(1);
        end
      end
    end

    assign core_ack_q[core]  = ack_q;
    assign ratio_q[core]     = request_q;
    assign ratio_req_q[core] = pending_q;
    assign timed_out_q[core] = expired_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_timeout_q <= 1'b0;
    end else begin
      clk_timeout_q <= |core_expired;
    end
  end

  // ==========================================================================
  // Rail handshake
  // ==========================================================================
  assign rail_expired = rail_req_q && !rail_ack_i && !rail_reported_q && (reg_timeout_i != '0) &&
      ({1'b0, rail_timer_q} + (TimerW + 1)'(1) >= {1'b0, reg_timeout_i});

  assign rail_boot_restart = (boot_state_q == BootRailSafe) && (boot_state_d != BootRailSafe);
  assign rail_en = rail_boot_issue || rail_raise || rail_lower || rail_acked ||
      (rail_req_q && !rail_reported_q) || rail_boot_restart;

  mvp_clock_gate u_rail_gate (
      .clk_i    (clk_i),
      .en_i     (rail_en),
      .test_en_i(1'b0),
      .clk_o    (rail_clk)
  );

  always_ff @(posedge rail_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_ack_q      <= RailBootVcode;
      rail_code_q     <= RailBootVcode;
      rail_req_q      <= 1'b0;
      rail_timer_q    <= '0;
      rail_reported_q <= 1'b0;
      rail_boot_q     <= '0;
    end else begin
      // Issue
      if (rail_boot_issue) begin
        rail_req_q      <= 1'b1;
        rail_code_q     <= (boot_state_q == BootRailSafe) ? VmaxReset : RailBootVcode;
        rail_timer_q    <= '0;
        rail_reported_q <= 1'b0;
      end else if (rail_raise || rail_lower) begin
        rail_req_q      <= 1'b1;
        rail_code_q     <= rail_goal;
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
      if (rail_boot_restart) begin
        rail_boot_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_timeout_q <= 1'b0;
    end else begin
      reg_timeout_q <= rail_expired;
    end
  end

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
        vreg_boot_restart ^ (|vreg_held_floor);

    // verilog_format: off
    assign core_vcode_o        = '0;
    assign core_vreq_o         = '0;
    assign core_timeout_o      = '0;
    assign core_vreg_status_o  = '0;
    assign vreg_goal           = goal_q;
    assign vreg_idle           = '1;
    assign vreg_boot_done      = '1;
    assign vreg_rise_ok        = '0;
    assign vreg_adopt_free     = '1;
    assign vreg_adopt_ready    = '1;
    assign vreg_rail_target    = '0;
    assign vreg_rail_target_ok = 1'b0;
    assign vreg_rail_fit       = 1'b0;
    assign vreg_held_floor     = '0;
    // verilog_format: on
  end

  // ==========================================================================
  // Rail floor
  // ==========================================================================
  // The lowest rail code the sequencer can reach now. HEADROOM reads zero
  // without per-core rails. The code of RATIO_MIN is registered apart,
  // because it changes only with the active group.
  vcode_t floor_headroom;
  floor_t floor_sum;
  vcode_t floor_min_d;
  vcode_t floor_min_q;
  vcode_t floor_base;
  vcode_t floor_d;
  vcode_t floor_q;
  logic   floor_load;
  logic   floor_clk;

  assign floor_headroom = CORE_RAIL_EN ? vf_active_i.headroom : '0;
  assign floor_sum = floor_t'(vf_active_i.codes[vf_active_i.ratio_min]) +
      floor_t'(vf_active_i.guard) + floor_t'(floor_headroom);
  assign floor_min_d = (floor_sum > floor_t'(VmaxMax)) ? VmaxMax : floor_sum[VcodeW-1:0];

  always_comb begin
    floor_base = floor_min_q;
    if (reg_fault_i && (rail_ack_q > floor_base)) begin
      floor_base = rail_ack_q;
    end
  end

  if (CORE_RAIL_EN) begin : g_floor_held
    assign floor_d = (vreg_held_floor > floor_base) ? vreg_held_floor : floor_base;
  end else begin : g_floor_held
    assign floor_d = floor_base;
  end

  assign floor_load = (floor_d != floor_q) || (floor_min_d != floor_min_q);

  mvp_clock_gate u_floor_gate (
      .clk_i    (clk_i),
      .en_i     (floor_load),
      .test_en_i(1'b0),
      .clk_o    (floor_clk)
  );

  always_ff @(posedge floor_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_min_q <= RailBootVcode;
      floor_q     <= RailBootVcode;
    end else begin
      floor_min_q <= floor_min_d;
      floor_q     <= floor_d;
    end
  end

  assign rail_floor_o = floor_q;

  // ==========================================================================
  // Resynchronization and adoption
  // ==========================================================================
  // Rail to the reset VMAX, every core to the boot ratio, then the rail to the
  // boot code, each step as two handshakes of which the first is not trusted
  always_comb begin
    boot_state_d = boot_state_q;
    unique case (boot_state_q)
      BootWaitIdle: begin
        if (!(|ratio_ack_i) && !rail_ack_i && !(CORE_RAIL_EN && (|core_vack_i))) begin
          boot_state_d = BootRailSafe;
        end
      end
      BootRailSafe: begin
        if (rail_idle && (rail_boot_q == BootCountDone)) begin
          boot_state_d = CORE_RAIL_EN ? BootVregSafe : BootCores;
        end
      end
      BootVregSafe: begin
        if ((&vreg_idle) && (&vreg_boot_done)) begin
          boot_state_d = BootCores;
        end
      end
      BootCores: begin
        if ((&core_idle) && (&core_boot_done)) begin
          boot_state_d = CORE_RAIL_EN ? BootVregBoot : BootRail;
        end
      end
      BootVregBoot: begin
        if ((&vreg_idle) && (&vreg_boot_done)) begin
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

  assign vreg_boot_restart = (boot_state_q == BootVregSafe) && (boot_state_d != BootVregSafe);

  // With per-core rails an adoption does not wait on a timed-out handshake,
  // and switches once every core is legal under both groups
  if (CORE_RAIL_EN) begin : g_adopt_rules
    assign adopt_start = boundary_i && vf_pending_i && boot_done && !adopting_q && !vf_adopt_q &&
        (&(core_idle | timed_out_q)) && (&vreg_adopt_free) && rail_idle;

    assign adopt_done = adopting_q && settled && !vf_adopt_q && (&core_capped_worst) &&
        (&vreg_adopt_ready) && rail_idle && vreg_rail_target_ok &&
        (rail_ack_q >= vreg_rail_target);
  end else begin : g_adopt_rules
    assign adopt_start = boundary_i && vf_pending_i && boot_done && !adopting_q && !vf_adopt_q &&
        (&core_idle) && rail_idle;

    assign adopt_done = adopting_q && settled && !vf_adopt_q && (&core_capped) && rail_idle &&
        (rail_ack_q >= rail_target_q);
  end

  always_comb begin
    adopting_d = adopting_q;
    if (adopt_start) begin
      adopting_d = 1'b1;
    end else if (vf_adopt_q) begin
      adopting_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_state_q <= BootWaitIdle;
      adopting_q   <= 1'b0;
      vf_adopt_q   <= 1'b0;
    end else begin
      if (!boot_done) begin
        boot_state_q <= boot_state_d;
      end
      if (adopt_start || vf_adopt_q) begin
        adopting_q <= adopting_d;
      end
      vf_adopt_q <= adopt_done;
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
  // verilog_format: off
  localparam int unsigned NeedW        = VcodeW + 1;
  localparam int unsigned MaxTickLimit = 2 ** (TicksPerTimeoutW + 1);
  // verilog_format: on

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

    // A tick count stops at its limit, which is at most 128, so it never wraps
    `MVP_ASSERT(a_ticks_bounded, g_core[core].ticks_q <= tick_count_t'(MaxTickLimit), clk_i, rst_ni)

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
  `MVP_ASSERT(a_adopt_pulse, vf_adopt_o |=> !vf_adopt_o, clk_i, rst_ni)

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
  // Proof invariants
  // ==========================================================================
  // Named signals outside the SYNTHESIS guard, because Yosys reads the RTL
  // with SYNTHESIS defined and the proof wrappers assert them by name.
  // Synthesis removes them as unloaded. Needs are nine bits, so they never
  // wrap.
  typedef logic [VcodeW:0] code_need_t;

  function automatic code_need_t code_need(input vf_table_t codes, input vcode_t guard,
                                           input ratio_t ratio);
    return {1'b0, codes[ratio]} + {1'b0, guard};
  endfunction

  code_need_t [NUM_CORES-1:0] ack_need;
  code_need_t [NUM_CORES-1:0] ack_need_shadow;
  code_need_t [NUM_CORES-1:0] request_need;
  logic       [NUM_CORES-1:0] core_consistent;
  logic       [NUM_CORES-1:0] core_boot_state;
  logic       [NUM_CORES-1:0] ack_legal;
  logic       [NUM_CORES-1:0] rise_covered;
  logic       [NUM_CORES-1:0] lower_covered;
  logic       [NUM_CORES-1:0] adopt_lowers_only;
  logic       [NUM_CORES-1:0] adopt_top_covers;
  logic       [NUM_CORES-1:0] adopt_new_legal;
  code_need_t                 rail_ack_wide;
  code_need_t                 rail_code_wide;
  code_need_t                 rail_target_wide;
  code_need_t                 zero_need;
  code_need_t                 capped_top_need;
  code_need_t                 capped_top_need_shadow;
  ratio_t                     capped_top;
  logic                       rail_consistent;
  logic                       boot_consistent;
  logic                       adopt_consistent;
  logic                       adopt_target_covers;
  logic                       target_floor;

  boot_rank_t                 boot_rank;

  assign boot_rank        = rank_of(boot_state_q);
  assign rail_ack_wide    = {1'b0, rail_ack_q};
  assign rail_code_wide   = {1'b0, rail_code_q};
  assign rail_target_wide = {1'b0, rail_target_q};

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_proof
    assign ack_need[core] = code_need(vf_active_i.codes, vf_active_i.guard, core_ack_q[core]);
    assign ack_need_shadow[core] = code_need(
        vf_shadow_i.codes, vf_shadow_i.guard, core_ack_q[core]
    );
    assign request_need[core] = code_need(vf_active_i.codes, vf_active_i.guard, ratio_q[core]);

    // An idle handshake holds its last request, which was acknowledged
    assign core_consistent[core] = ratio_req_q[core] || (ratio_q[core] == core_ack_q[core]);

    // Boot handshake count and boot ratio
    assign core_boot_state[core] = (g_core[core].boot_q <= BootCountDone)
        && ((boot_state_q != BootCores) || !ratio_req_q[core] || !core_boot_done[core])
        && ((boot_rank > RankCores) || !ratio_req_q[core] || (ratio_q[core] == BootRatio))
        && (boot_done || (core_ack_q[core] == BootRatio && ratio_q[core] == BootRatio))
        && ((boot_rank >= RankCores) || (!ratio_req_q[core] && g_core[core].boot_q == '0))
        && ((boot_rank <= RankCores) || (core_boot_done[core]
            && (boot_done || !ratio_req_q[core])));

    // Acknowledged ratio legal at the acknowledged rail code
    assign ack_legal[core] = ack_need[core] <= rail_ack_wide;

    // A rise is requested only at a ratio that the acknowledged rail covers
    assign rise_covered[core] = !ratio_req_q[core] || (ratio_q[core] <= core_ack_q[core])
        || (request_need[core] <= rail_ack_wide);

    // A rail decrease is requested only at a code that covers every ratio
    // the core can run at
    assign lower_covered[core] = !rail_lower_pending
        || ((request_need[core] <= rail_code_wide) && (ack_need[core] <= rail_code_wide));

    // While adopting, cores are only lowered, and once the cap is found the
    // highest ratio covers every core
    assign adopt_lowers_only[core] = !adopting_q || !ratio_req_q[core]
        || (ratio_q[core] <= core_ack_q[core]) || (CORE_RAIL_EN && timed_out_q[core]);
    assign adopt_top_covers[core] = CORE_RAIL_EN || !(adopting_q && cap_valid)
        || (top_q >= core_ack_q[core]);

    // At the adoption every acknowledged ratio is legal under the new group
    // With per-core rails a timed-out clock request may still be up
    assign adopt_new_legal[core] = !vf_adopt_q
        || ((CORE_RAIL_EN || !ratio_req_q[core]) && (ack_need_shadow[core] <= rail_ack_wide));
  end

  assign rail_consistent = (rail_req_q || (rail_code_q == rail_ack_q))
      && (rail_boot_q <= BootCountDone)
      && ((stage_valid_q & (stage_valid_q + TargetStages'(1))) == '0);

  // Boot steps: the rail at the reset VMAX, the cores, then the boot code
  assign boot_consistent = (CORE_RAIL_EN ? (boot_rank <= RankRun) : (boot_state_q <= BootRun))
      && ((boot_state_q != BootWaitIdle) || (!rail_req_q && rail_boot_q == '0
          && rail_ack_q == RailBootVcode))
      && ((boot_state_q != BootRailSafe) || ((!rail_req_q || rail_code_q == VmaxReset)
          && (rail_boot_q == '0 ? rail_ack_q == RailBootVcode : rail_ack_q == VmaxReset)))
      && ((boot_rank < RankVregSafe) || (boot_rank > RankVregBoot) || (!rail_req_q
          && rail_boot_q == '0 && rail_ack_q == VmaxReset))
      && ((boot_state_q != BootRail) || ((!rail_req_q || rail_code_q == RailBootVcode)
          && (rail_boot_q == '0 ? rail_ack_q == VmaxReset : rail_ack_q == RailBootVcode)))
      && ((boot_state_q != BootRun) || (rail_boot_q == BootCountDone))
      && (!rail_boot_step || !rail_req_q || (rail_boot_q != BootCountDone))
      && (boot_done || (!adopting_q && !vf_adopt_q));

  // Adoption runs on idle handshakes and raises the rail only, and the cap
  // is still valid when the group changes
  assign adopt_consistent = (!vf_adopt_q || (adopting_q && cap_valid && !rail_req_q))
      && (!adopting_q || !rail_req_q || (rail_code_q > rail_ack_q))
      && (!adopting_q || boot_done);

  // From the cycle after the cap is found, the rail target covers the capped
  // highest ratio under both groups
  assign capped_top = (top_q > cap) ? cap : top_q;
  assign capped_top_need = code_need(vf_active_i.codes, vf_active_i.guard, capped_top);
  assign capped_top_need_shadow = code_need(vf_shadow_i.codes, vf_shadow_i.guard, capped_top);
  assign adopt_target_covers = CORE_RAIL_EN || !(adopting_q && cap_valid && stage_valid_q[0])
      || ((capped_top_need <= rail_target_wide) && (capped_top_need_shadow <= rail_target_wide));

  // The rail target is never below the need of ratio 0
  assign zero_need = code_need(vf_active_i.codes, vf_active_i.guard, '0);
  assign target_floor = zero_need <= rail_target_wide;

  `MVP_ASSERT(a_core_consistent, &core_consistent, clk_i, rst_ni)
  `MVP_ASSERT(a_core_boot_state, &core_boot_state, clk_i, rst_ni)
  `MVP_ASSERT(a_ack_legal, &ack_legal, clk_i, rst_ni)
  `MVP_ASSERT(a_rise_covered, &rise_covered, clk_i, rst_ni)
  `MVP_ASSERT(a_lower_covered, &lower_covered, clk_i, rst_ni)
  `MVP_ASSERT(a_adopt_lowers_only, &adopt_lowers_only, clk_i, rst_ni)
  `MVP_ASSERT(a_adopt_top_covers, &adopt_top_covers, clk_i, rst_ni)
  `MVP_ASSERT(a_adopt_target_covers, adopt_target_covers, clk_i, rst_ni)
  `MVP_ASSERT(a_adopt_new_legal, &adopt_new_legal, clk_i, rst_ni)
  `MVP_ASSERT(a_rail_consistent, rail_consistent, clk_i, rst_ni)
  `MVP_ASSERT(a_boot_consistent, boot_consistent, clk_i, rst_ni)
  `MVP_ASSERT(a_adopt_consistent, adopt_consistent, clk_i, rst_ni)
  `MVP_ASSERT(a_target_floor, target_floor, clk_i, rst_ni)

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
  `MVP_COVER(c_rail_late_ack, rail_req_o && rail_ack_i && rail_reported_q, clk_i, rst_ni)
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

  // Resynchronization with acknowledges still high from before the reset
  `MVP_COVER(c_resync_ack_in_flight,
             (boot_state_q == BootWaitIdle) && (rail_ack_i || (|ratio_ack_i)), clk_i, rst_ni)
  `MVP_COVER(c_resync_done, boot_done && !$past(boot_done), clk_i, rst_ni)
`endif

  // ==========================================================================
  // Proof invariants, per-core rails
  // ==========================================================================
  // Named like the shared-rail ones and kept outside the SYNTHESIS guard for
  // the proof wrapper. With per-core rails a core's frequency is judged
  // against its own core code, and the core code plus HEADROOM against the
  // rail. Codes are widened to nine bits, so no sum wraps. The core
  // regulators are read through their status, because g_vreg has a twin of
  // the same name without them that Verilator cannot see past.
  if (CORE_RAIL_EN) begin : g_rail_proof
    logic       [NUM_CORES-1:0] vreg_consistent;
    logic       [NUM_CORES-1:0] vreg_boot_state;
    logic       [NUM_CORES-1:0] frequency_safe;
    logic       [NUM_CORES-1:0] headroom_safe;
    logic       [NUM_CORES-1:0] switch_legal;
    logic                       rail_bounded;
    ratio_t     [NUM_CORES-1:0] frequency;
    vcode_t     [NUM_CORES-1:0] code_low;
    vcode_t     [NUM_CORES-1:0] code_high;
    code_need_t [NUM_CORES-1:0] code_need_active;
    code_need_t [NUM_CORES-1:0] code_need_shadow;
    vcode_t                     rail_low;
    code_need_t                 rail_low_wide;

    assign rail_low = rail_lower_pending ? rail_code_q : rail_ack_q;
    assign rail_low_wide = {1'b0, rail_low};

    // The rail stays at or below the reset VMAX, so every core code does
    // too, and a code target saturated at 255 never passes a compare
    assign rail_bounded = (rail_ack_q <= VmaxReset) && (rail_code_q <= VmaxReset)
        && (vreg_rail_target <= VmaxReset);

    for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
      vcode_t ack;
      vcode_t request;
      logic   pending;
      logic   boot_count_done;

      assign ack = core_vreg_status_o[core].ack;
      assign request = core_vreg_status_o[core].req;
      assign pending = core_vreg_status_o[core].pending;
      assign boot_count_done = vreg_boot_done[core];

      assign frequency[core] = (ratio_req_q[core] && (ratio_q[core] > core_ack_q[core])) ?
          ratio_q[core] : core_ack_q[core];
      assign code_low[core] = (pending && (request < ack)) ? request : ack;
      assign code_high[core] = (pending && (request > ack)) ? request : ack;
      assign code_need_active[core] = code_need(
          vf_active_i.codes, vf_active_i.guard, frequency[core]
      );
      assign code_need_shadow[core] = code_need(
          vf_shadow_i.codes, vf_shadow_i.guard, frequency[core]
      );

      // An idle core regulator handshake holds its acknowledged code
      assign vreg_consistent[core] = pending || (request == ack);

      // Codes of each boot step. The handshake count restarts when the safe
      // step ends.
      assign vreg_boot_state[core] =
          ((boot_rank >= RankVregSafe) || (!pending && !boot_count_done && ack == BootVcode
              && request == BootVcode))
          && ((boot_state_q != BootVregSafe) || ((!pending || request == ResyncCoreVcode)
              && (ack == BootVcode || ack == ResyncCoreVcode)
              && (!boot_count_done || (!pending && ack == ResyncCoreVcode))))
          && ((boot_state_q != BootCores) || (!pending && !boot_count_done
              && ack == ResyncCoreVcode))
          && ((boot_state_q != BootVregBoot) || ((!pending || request == BootVcode)
              && (ack == ResyncCoreVcode || ack == BootVcode)
              && (!boot_count_done || (!pending && ack == BootVcode))))
          && ((boot_rank <= RankVregBoot) || (boot_count_done
              && (boot_done || (!pending && ack == BootVcode))));

      // Both invariant parts on the sequencer's own state
      assign frequency_safe[core] = !boot_done || (code_need_active[core] <= {1'b0, code_low[core]});
      assign headroom_safe[core] = !boot_done
          || ({1'b0, code_high[core]} + {1'b0, vf_active_i.headroom} <= rail_low_wide);

      // At the switch every core is legal under the new group too
      assign switch_legal[core] = !vf_adopt_q
          || ((code_need_shadow[core] <= {1'b0, code_low[core]})
              && ({1'b0, code_high[core]} + {1'b0, vf_shadow_i.headroom} <= rail_low_wide));
    end

    `MVP_ASSERT(a_vreg_consistent, &vreg_consistent, clk_i, rst_ni)
    `MVP_ASSERT(a_vreg_boot_state, &vreg_boot_state, clk_i, rst_ni)
    `MVP_ASSERT(a_frequency_safe, &frequency_safe, clk_i, rst_ni)
    `MVP_ASSERT(a_headroom_safe, &headroom_safe, clk_i, rst_ni)
    `MVP_ASSERT(a_switch_legal, &switch_legal, clk_i, rst_ni)
    `MVP_ASSERT(a_rail_bounded, rail_bounded, clk_i, rst_ni)
  end

endmodule
