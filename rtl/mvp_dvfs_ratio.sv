// ============================================================================
// mvp_dvfs_ratio.sv : clock generator handshakes and their timeouts
// ============================================================================

module mvp_dvfs_ratio
  import mvp_pkg::*;
  import mvp_dvfs_pkg::*;
#(
    parameter int unsigned NUM_CORES = 16
) (
    input  logic                        clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  timer_t                      clk_timeout_i,
    input  logic                        boot_cores_i,
    input  logic        [NUM_CORES-1:0] boot_issue_i,
    input  logic        [NUM_CORES-1:0] lower_i,
    input  logic        [NUM_CORES-1:0] raise_i,
    input  ratio_t      [NUM_CORES-1:0] goal_i,
    output ratio_t      [NUM_CORES-1:0] ratio_o,
    output logic        [NUM_CORES-1:0] ratio_req_o,
    input  logic        [NUM_CORES-1:0] ratio_ack_i,
    output ratio_t      [NUM_CORES-1:0] ack_o,
    output logic        [NUM_CORES-1:0] timed_out_o,
    output logic        [NUM_CORES-1:0] idle_o,
    output logic        [NUM_CORES-1:0] quiet_o,
    output logic        [NUM_CORES-1:0] acked_o,
    output logic        [NUM_CORES-1:0] boot_done_o,
    output boot_count_t [NUM_CORES-1:0] boot_count_o,
    output logic                        clk_timeout_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Handshake state
  // ==========================================================================
  ratio_t      [NUM_CORES-1:0] core_ack_q;
  ratio_t      [NUM_CORES-1:0] ratio_q;
  logic        [NUM_CORES-1:0] ratio_req_q;
  logic        [NUM_CORES-1:0] timed_out_q;
  logic        [NUM_CORES-1:0] core_idle;
  logic        [NUM_CORES-1:0] core_quiet;
  logic        [NUM_CORES-1:0] ack_seen_q;
  logic        [NUM_CORES-1:0] core_acked;
  logic        [NUM_CORES-1:0] core_counting;
  logic        [NUM_CORES-1:0] core_expired;
  logic        [NUM_CORES-1:0] core_boot_done;
  boot_count_t [NUM_CORES-1:0] core_boot_q;
  logic                        clk_timeout_q;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      core_idle[core]  = !ratio_req_q[core] && !ratio_ack_i[core];
      core_acked[core] = ratio_req_q[core] && ratio_ack_i[core];
      core_quiet[core] = !ratio_req_q[core] && !ack_seen_q[core];
    end
  end

  // The adoption rules take the acknowledges of the cycle before, to keep
  // the input ports off the path to every issue. Reset takes them as high.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_seen_q <= '1;
    end else begin
      ack_seen_q <= ratio_ack_i;
    end
  end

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
  tick_count_t tick_limit;
  logic        any_counting;
  logic        tick;

  assign any_counting = |core_counting;

  mvp_timeout_tick u_timeout (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .timeout_i   (clk_timeout_i),
      .count_i     (any_counting),
      .tick_o      (tick),
      .tick_limit_o(tick_limit)
  );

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

    assign issue                = boot_issue_i[core] || lower_i[core] || raise_i[core];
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
          request_q <= boot_issue_i[core] ? BootRatio : goal_i[core];
          ticks_q   <= '0;
        end

        // Acknowledge, or a tick while waiting
        if (core_acked[core]) begin
          pending_q <= 1'b0;
          ack_q     <= request_q;
          expired_q <= 1'b0;
          if (boot_cores_i) begin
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
    assign core_boot_q[core] = boot_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_timeout_q <= 1'b0;
    end else begin
      clk_timeout_q <= |core_expired;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign ratio_o       = ratio_q;
  assign ratio_req_o   = ratio_req_q;
  assign ack_o         = core_ack_q;
  assign timed_out_o   = timed_out_q;
  assign idle_o        = core_idle;
  assign quiet_o       = core_quiet;
  assign acked_o       = core_acked;
  assign boot_done_o   = core_boot_done;
  assign boot_count_o  = core_boot_q;
  assign clk_timeout_o = clk_timeout_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  localparam int unsigned MaxTickLimit = 2 ** (TicksPerTimeoutW + 1);

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_assert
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
  end
`endif

endmodule
