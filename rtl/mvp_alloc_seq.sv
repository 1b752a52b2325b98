// ============================================================================
// mvp_alloc_seq.sv : allocator phase sequencer and rail code search
// ============================================================================

module mvp_alloc_seq
  import mvp_pkg::*;
  import mvp_alloc_pkg::*;
#(
    parameter int unsigned NUM_CORES    = 16,
    parameter bit          CORE_RAIL_EN = 1'b0
) (
    input  logic           clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           start_i,
    input  vcode_t         vmax_i,
    input  vcode_t         code_lo_i,
    input  vcode_t         code_floor_i,
    input  ratio_t         ratio_lo_i,
    input  ratio_t         rmax_i,
    input  vcode_t         search_code_i,
    output ratio_t         search_ratio_o,
    input  logic           htab_busy_i,
    input  logic           div_done_i,
    output logic           div_start_o,
    input  logic           budget_valid_i,
    input  logic           over_budget_i,
    input  logic           cost_idle_i,
    input  logic           share_idle_i,
    input  logic           reserve_valid_i,
    input  logic           trial_yes_i,
    input  logic           step_fits_i,
    input  logic           step_last_i,
    input  logic           weights_zero_i,
    input  logic           freed_zero_i,
    input  logic           eval_free_i,
    input  logic           weights_return_i,
    input  logic           freed_return_i,
    output logic           run_active_o,
    output phase_set_t     phase_o,
    output alloc_context_e context_o,
    output slot_t          slot_o,
    output slot_flags_t    slot_flags_o,
    output bit_t           bit_o,
    output logic           generation_o,
    output logic           conflict_o,
    output vcode_t         code_o,
    output logic           code_load_o,
    output logic           leak_load_o,
    output logic           eval_post_o,
    output logic           mf_publish_o,
    output logic           budget_load_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Local types and constants
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned Turn       = fit_turn(CORE_RAIL_EN);
  localparam int unsigned RoundSlots = (NUM_CORES > Turn) ? NUM_CORES : Turn;
  // verilog_format: on

  typedef enum logic [1:0] {
    SlotStep  = 2'd0,
    SlotHold  = 2'd1,
    SlotClear = 2'd2,
    SlotFirst = 2'd3
  } slot_op_e;

  // verilog_format: off
  localparam slot_t CountSlot = slot_t'(3);
  localparam slot_t PrepFirst = slot_t'(PrepFirstCore);
  localparam slot_t PrepEnd   = slot_t'(NUM_CORES + PrepFirstCore);
  localparam slot_t SetupPost = slot_t'(1);
  localparam slot_t CoreSlots = slot_t'(NUM_CORES);
  localparam slot_t PairSlots = slot_t'(2 * NUM_CORES);
  localparam slot_t RoundEnd  = slot_t'(RoundSlots - 1);
  localparam slot_t TurnEnd   = slot_t'(Turn - 1);
  localparam bit_t TopBit     = bit_t'(RatioW - 1);
  localparam logic [1:0] Settle = CORE_RAIL_EN ? 2'(WattsSettle) : 2'd0;
  // verilog_format: on

  function automatic phase_set_t phase_bit(input alloc_phase_e phase);
    return phase_set_t'(1) << phase;
  endfunction

  function automatic slot_flags_t decode_slot(input slot_t slot);
    slot_flags_t flags;
    flags.zero       = (slot == '0);
    flags.post       = (slot == SetupPost);
    flags.count      = (slot == CountSlot);
    flags.prep_end   = (slot == PrepEnd);
    flags.prep_core  = (slot >= PrepFirst) && (slot < PrepEnd);
    flags.core       = (slot < CoreSlots);
    flags.pair       = (slot < PairSlots);
    flags.round_end  = (slot == RoundEnd);
    flags.round_past = (slot > RoundEnd);
    flags.turn_end   = (slot == TurnEnd);
    flags.turn_past  = (slot > TurnEnd);
    return flags;
  endfunction

  // ==========================================================================
  // Control state
  // ==========================================================================
  alloc_phase_e   state_q;
  alloc_phase_e   state_d;
  phase_set_t     phase_q;
  alloc_context_e context_q;
  alloc_context_e context_d;
  slot_t          slot_q;
  slot_t          slot_d;
  slot_op_e       slot_op;
  slot_flags_t    slot_flags_q;
  slot_flags_t    slot_flags_d;
  slot_flags_t    slot_step_flags;
  bit_t           bit_q;
  bit_t           bit_d;
  logic           generation_q;
  logic           conflict_q;
  logic           conflict_d;
  logic           budget_wait_q;
  logic           budget_seen_q;
  logic           weights_ready_q;
  logic           weights_ready_d;
  logic           freed_ready_q;
  logic           freed_ready_d;
  logic           code_load;
  logic           leak_load;
  logic           eval_post;
  logic           mf_done;
  logic           mf_publish;
  logic           run_active;
  alloc_phase_e   publish_next;

  assign publish_next = CORE_RAIL_EN ? PhaseDivide : PhasePublish;
  logic run_clk;

  assign run_active = start_i || !phase_q[PhaseIdle];

  mvp_clock_gate u_run_gate (
      .clk_i    (clk_i),
      .en_i     (run_active),
      .test_en_i(1'b0),
      .clk_o    (run_clk)
  );

  // ==========================================================================
  // Rail code search
  // ==========================================================================
  vcode_t       code_q;
  vcode_t       code_d;
  vcode_t       lo_q;
  vcode_t       lo_d;
  vcode_t       hi_q;
  vcode_t       hi_d;
  vcode_t       search_mid;
  vcode_t       point_q;
  vcode_t       point_d;
  logic         raised_q;
  logic         raised_d;
  vcode_t       trial_point;
  logic         settled;
  logic         div_start;
  logic   [1:0] settle_q;
  logic   [1:0] settle_d;

  // Without per-core rails the search runs over codes. With them it runs
  // over ratios, and a trial takes the rail code its ratio needs.
  assign search_mid     = lo_q + vcode_t'((9'(hi_q) - 9'(lo_q) + 9'd1) >> 1);
  assign search_ratio_o = ratio_t'((lo_q < hi_q) ? search_mid : lo_q);
  assign settled        = (settle_q == Settle);
  assign trial_point    = CORE_RAIL_EN ? point_q : code_q;

  always_ff @(posedge run_clk) begin
    code_q   <= code_d;
    lo_q     <= lo_d;
    hi_q     <= hi_d;
    point_q  <= point_d;
    raised_q <= raised_d;
  end

  // ==========================================================================
  // Minimum feasible budget cycle
  // ==========================================================================
  // With per-core rails MF is handed over in a fixed cycle of the run, the
  // start cycle plus MfCycle, whether or not the run builds the table. The
  // sequence goes on to the floor context once MF is computed, and the
  // divider holds MF until the budget arrives, which is never before the
  // handover.
  if (CORE_RAIL_EN) begin : g_mf_timer
    localparam int unsigned MfCycle = mf_cycle_rail(NUM_CORES);
    localparam int unsigned TimerW = $clog2(MfCycle);

    typedef logic [TimerW-1:0] timer_t;

    localparam timer_t TimerDue = timer_t'(MfCycle - 1);

    timer_t timer_q;
    logic   mf_ready_q;
    logic   mf_due;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        timer_q    <= '0;
        mf_ready_q <= 1'b0;
      end else begin
        if (start_i) begin
          timer_q <= timer_t'(1);
        end else if (timer_q == TimerDue) begin
          timer_q <= '0;
        end else if (timer_q != '0) begin
          timer_q <= timer_q + timer_t'(1);
        end

        if (start_i || mf_publish) begin
          mf_ready_q <= 1'b0;
        end else if (mf_done) begin
          mf_ready_q <= 1'b1;
        end
      end
    end

    assign mf_due     = (timer_q == TimerDue) && !start_i;
    assign mf_publish = mf_due;

    // MF computed by its fixed cycle, and the divider not restarted before
    // the budget that follows it
    `MVP_ASSERT(a_mf_ready_in_time, mf_due |-> mf_ready_q || mf_done, clk_i, rst_ni)
    `MVP_ASSERT(a_mf_computed_once, mf_done |-> !mf_ready_q, clk_i, rst_ni)
    `MVP_ASSERT(a_mf_divider_held, mf_ready_q |-> !div_start, clk_i, rst_ni)
  end else begin : g_mf_direct
    assign mf_publish = mf_done;
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always_comb begin
    state_d         = state_q;
    context_d       = context_q;
    slot_op         = SlotStep;
    bit_d           = bit_q;
    code_d          = code_q;
    lo_d            = lo_q;
    hi_d            = hi_q;
    point_d         = point_q;
    raised_d        = raised_q;
    settle_d        = '0;
    div_start       = 1'b0;
    conflict_d      = conflict_q;
    weights_ready_d = weights_ready_q;
    freed_ready_d   = freed_ready_q;
    code_load       = 1'b0;
    leak_load       = 1'b0;
    eval_post       = 1'b0;
    mf_done         = 1'b0;

    unique case (state_q)
      PhaseIdle: begin
        slot_op = SlotClear;
      end

      // Post the weight reciprocal without checking the request register. The
      // leakage unit never requests the evaluator in two cycles running, so a
      // request left by an abandoned run is taken within two cycles of the
      // start, and nothing else is posted before this slot.
      PhasePrep: begin
        if (slot_flags_q.prep_end && CORE_RAIL_EN && (htab_busy_i || !eval_free_i)) begin
          slot_op = SlotHold;
        end else if (slot_flags_q.prep_end) begin
          state_d   = PhaseSetup;
          context_d = CtxMin;
          code_d    = code_lo_i;
          slot_op   = SlotClear;
          if (weights_zero_i) begin
            weights_ready_d = 1'b1;
          end else begin
            eval_post = 1'b1;
          end
        end
      end

      PhaseSetup: begin
        if (slot_flags_q.zero) begin
          code_load = 1'b1;
          leak_load = 1'b1;
        end
        if (slot_flags_q.post) begin
          eval_post = eval_free_i;
          if (!eval_free_i) begin
            slot_op = SlotHold;
          end
        end
        if (slot_flags_q.count) begin
          state_d = PhaseBase;
          slot_op = SlotClear;
        end
      end

      PhaseBase: begin
        if (!slot_flags_q.core) begin
          slot_op = SlotHold;
          if (cost_idle_i && reserve_valid_i) begin
            slot_op = SlotClear;
            unique case (context_q)
              CtxMin: begin
                if (CORE_RAIL_EN) begin
                  state_d = PhaseDivide;
                end else begin
                  mf_done   = 1'b1;
                  state_d   = PhaseSetup;
                  context_d = CtxFloor;
                  code_d    = code_floor_i;
                end
              end
              CtxFloor: begin
                state_d = PhaseBudget;
              end
              default: begin
                if ((context_q == CtxTrial) && !settled) begin
                  slot_op  = SlotHold;
                  settle_d = settle_q + 2'd1;
                end else if ((context_q == CtxTrial) && over_budget_i) begin
                  hi_d    = trial_point - vcode_t'(1);
                  state_d = PhaseSearch;
                end else if (weights_ready_q) begin
                  state_d = PhaseShare1;
                end else begin
                  slot_op = SlotHold;
                end
              end
            endcase
          end
        end
      end

      PhaseBudget: begin
        slot_op = SlotClear;
        if (budget_seen_q && !settled) begin
          settle_d = settle_q + 2'd1;
        end else if (budget_seen_q) begin
          conflict_d = over_budget_i;
          lo_d       = CORE_RAIL_EN ? vcode_t'(ratio_lo_i) : code_lo_i;
          hi_d       = CORE_RAIL_EN ? vcode_t'(rmax_i) : vmax_i;
          raised_d   = 1'b0;
          state_d    = PhaseSearch;
        end
      end

      PhaseSearch: begin
        slot_op = SlotClear;
        state_d = PhaseSetup;
        if (lo_q < hi_q) begin
          context_d = CtxTrial;
          code_d    = CORE_RAIL_EN ? search_code_i : search_mid;
          point_d   = search_mid;
        end else begin
          context_d = CtxFinal;
          code_d    = lo_q;
          if (CORE_RAIL_EN) begin
            code_d = raised_q ? search_code_i : code_lo_i;
          end
        end
      end

      PhaseShare1: begin
        if (!slot_flags_q.core) begin
          slot_op = SlotHold;
          if (share_idle_i) begin
            state_d = PhaseCap;
            slot_op = SlotClear;
          end
        end
      end

      PhaseCap: begin
        if ((context_q == CtxTrial) ? !slot_flags_q.pair : !slot_flags_q.core) begin
          slot_op = SlotHold;
          if (cost_idle_i) begin
            state_d       = PhaseRecip;
            freed_ready_d = freed_zero_i;
            slot_op       = SlotClear;
          end
        end
      end

      PhaseRecip: begin
        slot_op = SlotClear;
        if (freed_ready_q) begin
          state_d = PhaseShare2;
        end else if (slot_flags_q.zero) begin
          eval_post = eval_free_i;
          if (!eval_free_i) begin
            slot_op = SlotHold;
          end else begin
            slot_op = SlotFirst;
          end
        end else begin
          slot_op = SlotHold;
        end
      end

      PhaseShare2: begin
        if (!slot_flags_q.core) begin
          slot_op = SlotHold;
          if (share_idle_i) begin
            slot_op = SlotClear;
            if (context_q == CtxTrial) begin
              state_d = PhaseSearch;
              if (trial_yes_i) begin
                lo_d     = trial_point;
                raised_d = 1'b1;
              end else begin
                hi_d = trial_point - vcode_t'(1);
              end
            end else begin
              state_d = PhaseFit;
              bit_d   = TopBit;
            end
          end
        end
      end

      PhaseFit: begin
        if (slot_flags_q.round_end) begin
          if (bit_q != '0) begin
            slot_op = SlotClear;
            bit_d   = bit_q - bit_t'(1);
          end
        end else if (slot_flags_q.round_past) begin
          slot_op = SlotHold;
          if (cost_idle_i) begin
            state_d = PhaseSum;
            slot_op = SlotClear;
          end
        end
      end

      PhaseSum: begin
        if (!slot_flags_q.core && !settled) begin
          slot_op  = SlotHold;
          settle_d = settle_q + 2'd1;
        end else if (!slot_flags_q.core) begin
          slot_op = SlotClear;
          state_d = over_budget_i ? PhaseStep : publish_next;
        end
      end

      PhaseStep: begin
        slot_op = SlotClear;
        if (step_fits_i) begin
          state_d = PhaseStepFit;
          bit_d   = TopBit;
        end else if (step_last_i) begin
          state_d = publish_next;
        end
      end

      PhaseStepFit: begin
        if (slot_flags_q.turn_end) begin
          if (bit_q != '0) begin
            slot_op = SlotClear;
            bit_d   = bit_q - bit_t'(1);
          end
        end else if (slot_flags_q.turn_past) begin
          slot_op = SlotHold;
          if (cost_idle_i) begin
            state_d = publish_next;
          end
        end
      end

      // The watts of MF or of the granted sum are rounded up, from the cycle
      // after the last charge settled
      PhaseDivide: begin
        if (slot_flags_q.post) begin
          div_start = 1'b1;
        end
        if (slot_flags_q.count) begin
          slot_op = SlotHold;
          if (div_done_i) begin
            slot_op = SlotClear;
            if (context_q == CtxMin) begin
              mf_done   = 1'b1;
              state_d   = PhaseSetup;
              context_d = CtxFloor;
              code_d    = code_floor_i;
            end else begin
              state_d = PhasePublish;
            end
          end
        end
      end

      PhasePublish: begin
        state_d = PhaseIdle;
        slot_op = SlotClear;
      end

      default: begin
        state_d = PhaseIdle;
      end
    endcase

    if (weights_return_i) begin
      weights_ready_d = 1'b1;
    end
    if (freed_return_i) begin
      freed_ready_d = 1'b1;
    end

    // A new held set abandons the run in progress
    if (start_i) begin
      state_d         = PhasePrep;
      slot_op         = SlotClear;
      conflict_d      = 1'b0;
      weights_ready_d = 1'b0;
      freed_ready_d   = 1'b0;
      mf_done         = 1'b0;
    end
  end

  // Slot and its compares for the next cycle. The compares of the stepped
  // slot are formed from the present slot, so the late phase decisions only
  // select among finished flags.
  assign slot_step_flags = decode_slot(slot_q + slot_t'(1));

  always_comb begin
    unique case (slot_op)
      SlotHold: begin
        slot_d       = slot_q;
        slot_flags_d = slot_flags_q;
      end
      SlotClear: begin
        slot_d       = '0;
        slot_flags_d = decode_slot('0);
      end
      SlotFirst: begin
        slot_d       = slot_t'(1);
        slot_flags_d = decode_slot(slot_t'(1));
      end
      default: begin
        slot_d       = slot_q + slot_t'(1);
        slot_flags_d = slot_step_flags;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= PhaseIdle;
      phase_q         <= phase_bit(PhaseIdle);
      context_q       <= CtxMin;
      slot_q          <= '0;
      slot_flags_q    <= decode_slot('0);
      bit_q           <= '0;
      generation_q    <= 1'b0;
      conflict_q      <= 1'b0;
      weights_ready_q <= 1'b0;
      freed_ready_q   <= 1'b0;
      budget_wait_q   <= 1'b0;
      budget_seen_q   <= 1'b0;
      settle_q        <= '0;
    end else begin
      settle_q        <= settle_d;
      state_q         <= state_d;
      phase_q         <= phase_bit(state_d);
      context_q       <= context_d;
      slot_q          <= slot_d;
      slot_flags_q    <= slot_flags_d;
      bit_q           <= bit_d;
      conflict_q      <= conflict_d;
      weights_ready_q <= weights_ready_d;
      freed_ready_q   <= freed_ready_d;
      if (start_i) begin
        generation_q  <= !generation_q;
        budget_wait_q <= 1'b0;
        budget_seen_q <= 1'b0;
      end else if (mf_publish) begin
        budget_wait_q <= 1'b1;
      end else if (budget_valid_i && budget_wait_q) begin
        budget_wait_q <= 1'b0;
        budget_seen_q <= 1'b1;
      end
    end
  end

  assign run_active_o  = run_active;
  assign phase_o       = phase_q;
  assign context_o     = context_q;
  assign slot_o        = slot_q;
  assign slot_flags_o  = slot_flags_q;
  assign bit_o         = bit_q;
  assign generation_o  = generation_q;
  assign conflict_o    = conflict_q;
  assign code_o        = code_q;
  assign code_load_o   = code_load;
  assign leak_load_o   = leak_load;
  assign eval_post_o   = eval_post;
  assign mf_publish_o  = mf_publish;
  assign budget_load_o = budget_valid_i && budget_wait_q;
  assign div_start_o   = div_start;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // The decoded phase and slot compares match the phase and slot
  `MVP_ASSERT(a_phase_decoded, phase_q == phase_bit(state_q), clk_i, rst_ni)
  `MVP_ASSERT(a_slot_flags, slot_flags_q == decode_slot(slot_q), clk_i, rst_ni)

  `MVP_ASSERT(a_budget_after_mf, budget_valid_i |-> budget_wait_q, clk_i, rst_ni)

  // With per-core rails the leakage unit's requests are not spaced, so
  // these waits are taken there
  if (!CORE_RAIL_EN) begin : g_shared_rail_waits
    // Request register empty for the weight reciprocal
    `MVP_ASSERT(a_weights_post_free, phase_q[PhasePrep] && slot_flags_q.prep_end |-> eval_free_i,
                clk_i, rst_ni)

    // Request register empty for the pool reciprocal
    `MVP_ASSERT(a_freed_post_free,
                phase_q[PhaseRecip] && !freed_ready_q && slot_flags_q.zero |-> eval_free_i, clk_i,
                rst_ni)

    // Weight reciprocal back before the floor context
    `MVP_ASSERT(a_weights_back, phase_q[PhaseBase] && (context_q != CtxMin) |-> weights_ready_q,
                clk_i, rst_ni)
  end

  // Cost of the last step turn written before the turn ends
  `MVP_ASSERT(a_step_fit_drained, phase_q[PhaseStepFit] && slot_flags_q.turn_past |-> cost_idle_i,
              clk_i, rst_ni)
`endif

  // ==========================================================================
  // Cover points
  // ==========================================================================
`ifndef SYNTHESIS
  `MVP_COVER(c_run_restarted, start_i && (state_q != PhaseIdle), clk_i, rst_ni)

  // Rail code search
  `MVP_COVER(c_search_steps_down, (state_q == PhaseSearch) && (hi_q < $past(hi_q)), clk_i, rst_ni)
  `MVP_COVER(c_search_steps_up, (state_q == PhaseSearch) && (lo_q > $past(lo_q)), clk_i, rst_ni)
  `MVP_COVER(c_search_ends_at_vmax,
             (state_q == PhaseSetup) && (context_q == CtxFinal) && (code_q == vmax_i), clk_i,
             rst_ni)

  // Freed budget shared again, and the final sum check lowering a grant
  `MVP_COVER(c_redistribution, (state_q == PhaseRecip) && !freed_ready_q, clk_i, rst_ni)
  `MVP_COVER(c_sum_check_lowers, (state_q == PhaseStep) && ($past(state_q) == PhaseSum), clk_i,
             rst_ni)
`endif

endmodule
