// ============================================================================
// mvp_snap_engine.sv : snapshot framing, drain and staleness
// ============================================================================

module mvp_snap_engine
  import mvp_pkg::*;
#(
    parameter int unsigned NUM_CORES = 16
) (
    input  logic                         clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         interval_start_i,
    input  cycle_t                       cycle_i,
    input  logic         [          5:0] first_beat_timeout_i,
    input  logic         [          5:0] stall_limit_i,
    output logic         [NUM_CORES-1:0] snap_req_o,
    input  logic         [NUM_CORES-1:0] snap_valid_i,
    output logic         [NUM_CORES-1:0] snap_ready_o,
    input  event_count_t [NUM_CORES-1:0] snap_count_i,
    input  logic         [NUM_CORES-1:0] snap_last_i,
    output logic                         beat_valid_o,
    output snap_beat_t                   beat_o,
    output logic                         drain_done_o,
    output logic         [NUM_CORES-1:0] stale_o,
    output snap_status_t [NUM_CORES-1:0] snap_status_o,
    output logic                         stale_set_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  // verilog_format: off
  localparam cycle_t DrainStart       = cycle_t'(20);
  localparam int unsigned StallW      = 6;
  localparam int unsigned StaleCountW = 8;
  // verilog_format: on

  // verilog_format: off
  typedef logic [EventIdxW-1:0]   frame_t;
  typedef logic [StallW-1:0]      stall_t;
  typedef logic [StaleCountW-1:0] stale_count_t;
  typedef logic [NUM_CORES-1:0]   core_mask_t;
  // verilog_format: on

  // verilog_format: off
  localparam frame_t LastEvent           = frame_t'(NumEvents - 1);
  localparam frame_t FrameMax            = frame_t'(NumEvents);
  localparam stale_count_t StaleCountMax = '1;
  // verilog_format: on

  // Queued: the first beat came in time and the snapshot awaits or is in the
  // drain. Complete and stale hold from the end of the drain to cycle 0.
  typedef enum logic [1:0] {
    SnapWait     = 2'd0,
    SnapQueued   = 2'd1,
    SnapComplete = 2'd2,
    SnapStale    = 2'd3
  } snap_state_e;

  function automatic core_mask_t rotate(core_mask_t mask);
    return {mask[NUM_CORES-2:0], mask[NUM_CORES-1]};
  endfunction

  // ==========================================================================
  // Snapshot limits of the interval
  // ==========================================================================
  // Loaded in cycle 0, ahead of their first use in cycle 1, and held for the
  // whole interval
  logic   [5:0] first_beat_timeout_q;
  stall_t       stall_limit_q;
  logic         limit_clk;

  mvp_clock_gate u_limit_gate (
      .clk_i    (clk_i),
      .en_i     (interval_start_i),
      .test_en_i(1'b0),
      .clk_o    (limit_clk)
  );

  always_ff @(posedge limit_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      first_beat_timeout_q <= '0;
      stall_limit_q        <= '0;
    end else begin
      first_beat_timeout_q <= first_beat_timeout_i;
      stall_limit_q        <= stall_limit_i;
    end
  end

  // ==========================================================================
  // Schedule
  // ==========================================================================
  cycle_t first_beat_last;
  logic   first_beat_open;
  logic   first_beat_closing;
  logic   drain_start;
  logic   drain_last;
  logic   request_q;
  logic   deadline_q;

  assign first_beat_last    = cycle_t'(first_beat_timeout_q) + cycle_t'(1);
  assign first_beat_open    = (cycle_i <= first_beat_last);
  assign first_beat_closing = (cycle_i >= first_beat_last);
  assign drain_start        = (cycle_i == DrainStart - cycle_t'(1));
  assign drain_last         = (cycle_i == DrainDeadline - cycle_t'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q  <= 1'b0;
      deadline_q <= 1'b0;
    end else begin
      request_q  <= interval_start_i;
      deadline_q <= drain_last;
    end
  end

  assign snap_req_o = {NUM_CORES{request_q}};

  // ==========================================================================
  // Per-core handshake and framing events
  // ==========================================================================
  snap_state_e [NUM_CORES-1:0] state_q;
  snap_state_e [NUM_CORES-1:0] state_d;
  frame_t      [NUM_CORES-1:0] frame_q;
  frame_t      [NUM_CORES-1:0] frame_d;
  core_mask_t                  ready_q;
  core_mask_t                  ready_d;
  core_mask_t                  take;
  core_mask_t                  frame_zero;
  core_mask_t                  first_seen;
  core_mask_t                  draining;
  core_mask_t                  at_last_event;
  core_mask_t                  complete;
  core_mask_t                  misframed;
  core_mask_t                  stall;
  core_mask_t                  abandon;
  core_mask_t                  leave;
  core_mask_t                  first_pending_q;
  logic                        pending_clk;

  logic                        drain_active_q;
  logic                        drain_active_d;
  core_mask_t                  drain_sel_q;
  core_mask_t                  drain_sel_d;
  stall_t                      stall_count_q;
  logic                        stall_over;
  logic                        move;

  assign stall_over = (stall_count_q >= stall_limit_q);

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      take[core] = snap_valid_i[core] && ready_q[core];
      frame_zero[core] = (frame_q[core] == '0);
      at_last_event[core] = (frame_q[core] == LastEvent);
      first_seen[core] = (state_q[core] == SnapWait) && frame_zero[core] &&
          !first_pending_q[core] && snap_valid_i[core];

      draining[core] = drain_active_q && drain_sel_q[core] && (state_q[core] == SnapQueued);
      complete[core] = draining[core] && take[core] && snap_last_i[core] && at_last_event[core];
      misframed[core] = draining[core] && take[core] && (snap_last_i[core] != at_last_event[core]);
      stall[core] = draining[core] && ready_q[core] && !snap_valid_i[core];
      abandon[core] = misframed[core] || (stall[core] && stall_over);

      leave[core] = drain_sel_q[core] && ((state_q[core] == SnapStale) ||
                                          (state_q[core] == SnapComplete) ||
                                          complete[core] || abandon[core]);
    end
  end

  assign move = drain_active_q && (|leave);

  // ==========================================================================
  // Drain pointer
  // ==========================================================================
  // The pointer is one-hot so that the move decision, which arrives late from
  // snap_valid_i, selects between two prepared masks for the next ready.
  core_mask_t                start_sel_q;
  logic       [CoreIdxW-1:0] visited_q;
  logic                      drain_finish;
  logic                      drain_end;
  logic                      pointer_hold_d;
  logic                      drain_done_q;
  logic                      pointer_en;
  logic                      pointer_clk;

  assign drain_finish   = move && (visited_q == CoreIdxW'(NUM_CORES - 1));
  assign drain_end      = drain_active_q && (drain_finish || drain_last);

  // The drain takes no beat in the deadline cycle, but the core under the
  // pointer keeps its ready until the abandon at the end of that cycle
  assign pointer_hold_d = drain_active_q && drain_last && !drain_finish;

  always_comb begin
    drain_active_d = drain_active_q;
    if (drain_start) begin
      drain_active_d = 1'b1;
    end else if (drain_end) begin
      drain_active_d = 1'b0;
    end
  end

  always_comb begin
    drain_sel_d = drain_sel_q;
    if (drain_start) begin
      drain_sel_d = start_sel_q;
    end else if (move) begin
      drain_sel_d = rotate(drain_sel_q);
    end
  end

  assign pointer_en = drain_start || move;

  mvp_clock_gate u_pointer_gate (
      .clk_i    (clk_i),
      .en_i     (pointer_en),
      .test_en_i(1'b0),
      .clk_o    (pointer_clk)
  );

  always_ff @(posedge pointer_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_sel_q <= '0;
      start_sel_q <= core_mask_t'(1);
      visited_q   <= '0;
    end else begin
      drain_sel_q <= drain_sel_d;
      if (drain_start) begin
        start_sel_q <= rotate(start_sel_q);
        visited_q   <= '0;
      end else begin
        visited_q <= visited_q + CoreIdxW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_active_q <= 1'b0;
      drain_done_q   <= 1'b0;
    end else begin
      if (drain_start || drain_end) begin
        drain_active_q <= drain_active_d;
      end
      drain_done_q <= drain_end;
    end
  end

  // Stall cycles of the snapshot under the pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_count_q <= '0;
    end else if (drain_start || move) begin
      stall_count_q <= '0;
    end else if (|stall) begin
      stall_count_q <= stall_count_q + stall_t'(1);
    end
  end

  assign drain_done_o = drain_done_q;

  // ==========================================================================
  // Snapshot state, frame count and ready
  // ==========================================================================
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      frame_d[core] = frame_q[core];
      if (take[core]) begin
        if (snap_last_i[core]) begin
          frame_d[core] = '0;
        end else if (frame_q[core] != FrameMax) begin
          frame_d[core] = frame_q[core] + frame_t'(1);
        end
      end

      state_d[core] = state_q[core];
      if (interval_start_i) begin
        state_d[core] = SnapWait;
      end else begin
        unique case (state_q[core])
          SnapWait: begin
            if (first_seen[core] && first_beat_open) begin
              state_d[core] = SnapQueued;
            end else if (first_beat_closing || deadline_q) begin
              state_d[core] = SnapStale;
            end
          end
          SnapQueued: begin
            if (complete[core]) begin
              state_d[core] = SnapComplete;
            end else if (abandon[core] || deadline_q) begin
              state_d[core] = SnapStale;
            end
          end
          default: begin
          end
        endcase
      end

      // Low only while a snapshot that is not stale waits on a zero frame count
      ready_d[core] = !((frame_d[core] == '0) &&
                        ((state_d[core] == SnapWait) ||
                         ((state_d[core] == SnapQueued) &&
                          !((drain_active_d || pointer_hold_d) && drain_sel_d[core]))));
    end
  end

  // Reset leaves every core stale with ready low, so the first cycle after
  // reset takes no beat even though no snapshot is waiting
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NUM_CORES{SnapStale}};
      frame_q <= '0;
      ready_q <= '0;
    end else begin
      state_q <= state_d;
      ready_q <= ready_d;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (take[core]) begin
          frame_q[core] <= frame_d[core];
        end
      end
    end
  end

  assign snap_ready_o = ready_q;

  // A beat presented at frame count zero starts its frame even when it is not
  // taken, and the frame stays open while the beat is withdrawn. Showing it
  // again later must not start the snapshot of a later interval. Ready is
  // high whenever the frame count is not zero, so a beat left untaken is
  // always a first beat and the frame count needs no decode here. A beat is
  // taken only while presented, so the flags hold in every cycle without one.
  mvp_clock_gate u_pending_gate (
      .clk_i    (clk_i),
      .en_i     (|snap_valid_i),
      .test_en_i(1'b0),
      .clk_o    (pending_clk)
  );

  always_ff @(posedge pending_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      first_pending_q <= '0;
    end else begin
      first_pending_q <= ~take & (first_pending_q | snap_valid_i);
    end
  end

  // ==========================================================================
  // Forwarding
  // ==========================================================================
  always_comb begin
    beat_o = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (drain_sel_q[core]) begin
        beat_o.core |= CoreIdxW'(core);
        beat_o.event_idx |= frame_q[core];
        beat_o.count |= snap_count_i[core];
      end
    end
    beat_o.last  = |complete;
    beat_valid_o = |(draining & take);
  end

  // ==========================================================================
  // Stale flags and SNAP_STATUS
  // ==========================================================================
  core_mask_t                   stale;
  core_mask_t                   stale_q;
  stale_count_t [NUM_CORES-1:0] stale_count_q;
  logic                         status_clk;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      stale[core] = (state_q[core] != SnapComplete);
    end
  end

  mvp_clock_gate u_status_gate (
      .clk_i    (clk_i),
      .en_i     (deadline_q),
      .test_en_i(1'b0),
      .clk_o    (status_clk)
  );

  always_ff @(posedge status_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q       <= '0;
      stale_count_q <= '0;
    end else begin
      stale_q <= stale;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (stale[core] && (stale_count_q[core] != StaleCountMax)) begin
          stale_count_q[core] <= stale_count_q[core] + stale_count_t'(1);
        end
      end
    end
  end

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      snap_status_o[core] = '{stale: stale_q[core], stale_count: stale_count_q[core]};
    end
  end

  assign stale_o     = stale;
  assign stale_set_o = deadline_q && (|stale);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Core and event index of the beat expected next from the drain
  logic   [CoreIdxW-1:0] expect_core_q;
  frame_t                expect_idx_q;
  logic                  beat_in_order;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_core_q <= '0;
      expect_idx_q  <= '0;
    end else if (beat_valid_o) begin
      expect_core_q <= beat_o.core;
      expect_idx_q  <= beat_o.event_idx + frame_t'(1);
    end
  end

  assign beat_in_order = (beat_o.core == expect_core_q) && (beat_o.event_idx == expect_idx_q);

  `MVP_ASSERT(a_one_core_drained, $onehot0(draining), clk_i, rst_ni)
  `MVP_ASSERT(a_pointer_onehot, drain_active_q |-> $onehot(drain_sel_q), clk_i, rst_ni)
  `MVP_ASSERT(a_request_cycle, (snap_req_o != '0) == (cycle_i == cycle_t'(1)), clk_i, rst_ni)
  `MVP_ASSERT(a_beat_in_window,
              beat_valid_o |-> (cycle_i >= DrainStart) && (cycle_i < DrainDeadline), clk_i, rst_ni)
  `MVP_ASSERT(a_event_range, beat_valid_o |-> beat_o.event_idx < frame_t'(NumEvents), clk_i, rst_ni)
  `MVP_ASSERT(a_event_order, beat_valid_o && (beat_o.event_idx != '0) |-> beat_in_order, clk_i,
              rst_ni)
  `MVP_ASSERT(a_last_is_24th, beat_valid_o && beat_o.last |-> beat_o.event_idx == LastEvent, clk_i,
              rst_ni)
  `MVP_ASSERT(a_done_in_time,
              drain_done_o |-> (cycle_i > DrainStart) && (cycle_i <= DrainDeadline), clk_i, rst_ni)
  `MVP_ASSERT(a_stale_set_cycle, stale_set_o |-> cycle_i == DrainDeadline, clk_i, rst_ni)
  `MVP_ASSERT(a_drain_idle_at_start, drain_start |-> !drain_active_q, clk_i, rst_ni)
  `MVP_ASSERT(a_limits_held, !interval_start_i |=> $stable({first_beat_timeout_q, stall_limit_q}),
              clk_i, rst_ni)

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_checks
    `MVP_ASSERT(a_taken_is_forwarded,
                draining[core] && snap_valid_i[core] && snap_ready_o[core] |->
                    beat_valid_o && (beat_o.core == CoreIdxW'(core)),
                clk_i, rst_ni)
    `MVP_ASSERT(a_one_outstanding, snap_req_o[core] |-> $past(state_q[core] != SnapQueued), clk_i,
                rst_ni)
    `MVP_ASSERT(a_open_frame_ready, !frame_zero[core] |-> snap_ready_o[core], clk_i, rst_ni)
    `MVP_ASSERT(a_drained_core_ready, draining[core] |-> snap_ready_o[core], clk_i, rst_ni)
    `MVP_ASSERT(a_pending_at_frame_zero, first_pending_q[core] |-> frame_zero[core], clk_i, rst_ni)
  end
`endif

  // ==========================================================================
  // Cover points
  // ==========================================================================
`ifndef SYNTHESIS
  cycle_t     cover_first_last;
  core_mask_t cover_waiting;
  core_mask_t cover_queued;
  core_mask_t cover_stale;
  core_mask_t cover_at_last;
  core_mask_t cover_drain_take;
  core_mask_t cover_stalling;

  assign cover_first_last = cycle_t'(first_beat_timeout_i) + cycle_t'(1);

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_state_cover
    assign cover_waiting[core] = (state_q[core] == SnapWait);
    assign cover_queued[core]  = (state_q[core] == SnapQueued);
    assign cover_stale[core]   = (state_q[core] == SnapStale);
    assign cover_at_last[core] = (frame_q[core] == LastEvent);
  end

  assign cover_drain_take = {NUM_CORES{drain_active_q}} & drain_sel_q & cover_queued & ready_q &
      snap_valid_i;
  assign cover_stalling = {NUM_CORES{drain_active_q}} & drain_sel_q & cover_queued & ready_q &
      ~snap_valid_i & ~frame_zero;

  // First beat in the last cycle it is taken, and the timeout one cycle later
  `MVP_COVER(c_first_beat_last_cycle,
             (cycle_i == cover_first_last) && (|(cover_waiting & snap_valid_i & ~first_pending_q)),
             clk_i, rst_ni)
  `MVP_COVER(c_first_beat_timeout, !$past(deadline_q) && (|($past(cover_waiting) & cover_stale)),
             clk_i, rst_ni)
  `MVP_COVER(c_first_beat_withdrawn, |(first_pending_q & ~snap_valid_i), clk_i, rst_ni)

  // Stall limit, drain deadline and the beats of a stale core
  `MVP_COVER(c_stall_limit_reached, (|cover_stalling) && (stall_count_q >= stall_limit_i), clk_i,
             rst_ni)
  `MVP_COVER(c_drain_deadline, deadline_q && (|cover_queued), clk_i, rst_ni)
  `MVP_COVER(c_drain_finished_early, drain_done_o && !deadline_q, clk_i, rst_ni)
  `MVP_COVER(c_late_beat_discarded, |(cover_stale & ready_q & snap_valid_i), clk_i, rst_ni)

  // Last marker early and late
  `MVP_COVER(c_misframe_early, |(cover_drain_take & snap_last_i & ~cover_at_last), clk_i, rst_ni)
  `MVP_COVER(c_misframe_late, |(cover_drain_take & ~snap_last_i & cover_at_last), clk_i, rst_ni)

  `MVP_COVER(c_count_saturated, beat_valid_o && (beat_o.count == '1), clk_i, rst_ni)

  // The start moves one core per drain from core 0 after reset, so a start at
  // the last core means that every core has started one
  `MVP_COVER(c_drain_starts_last, $rose(drain_active_q) && drain_sel_q[NUM_CORES-1], clk_i, rst_ni)
`endif

endmodule
