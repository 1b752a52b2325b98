// ============================================================================
// mvp_fv_alloc_seq.sv : allocator sequencer timing invariants for a proof
// ============================================================================

module mvp_fv_alloc_seq
  import mvp_pkg::*;
  import mvp_alloc_pkg::*;
#(
    parameter int unsigned NUM_CORES    = 2,
    parameter bit          CORE_RAIL_EN = 1'b0
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       start_i,
    input held_set_t                  held_i,
    input alloc_cfg_t [NUM_CORES-1:0] alloc_cfg_i,
    input vf_group_t                  vf_active_i,
    input logic       [         15:0] power_scale_i,
    input logic       [         15:0] coef_v_i,
    input vcode_t                     v0_i,
    input logic                       table_changed_i,
    input power_t                     budget_i,
    input logic                       budget_valid_i,
    input logic                       leak_req_valid_i,
    input eval_req_t                  leak_req_i
);

  // ==========================================================================
  // Allocator and evaluator
  // ==========================================================================
  logic        [EvalClients-1:0] req_valid;
  logic        [EvalClients-1:0] req_ready;
  eval_req_t   [EvalClients-1:0] req;
  logic                          rsp_valid;
  eval_rsp_t                     rsp;

  /* verilator lint_off UNUSEDSIGNAL */
  power_t                        min_feasible;
  logic                          min_feasible_valid;
  target_set_t                   target;
  logic                          target_valid;
  ratio_t      [  NUM_CORES-1:0] alloc_ratio;
  power_t                        granted_sum;
  logic                          floor_conflict;
  /* verilator lint_on UNUSEDSIGNAL */

  assign req_valid[ClientLeak] = leak_req_valid_i;
  assign req[ClientLeak]       = leak_req_i;

  mvp_func_eval u_func_eval (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_i      (req),
      .rsp_valid_o(rsp_valid),
      .rsp_o      (rsp)
  );

  mvp_budget_alloc #(
      .NUM_CORES   (NUM_CORES),
      .CORE_RAIL_EN(CORE_RAIL_EN)
  ) u_budget_alloc (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .start_i             (start_i),
      .held_i              (held_i),
      .alloc_cfg_i         (alloc_cfg_i),
      .vf_active_i         (vf_active_i),
      .power_scale_i       (power_scale_i),
      .coef_v_i            (coef_v_i),
      .v0_i                (v0_i),
      .table_changed_i     (table_changed_i),
      .min_feasible_o      (min_feasible),
      .min_feasible_valid_o(min_feasible_valid),
      .budget_i            (budget_i),
      .budget_valid_i      (budget_valid_i),
      .eval_req_valid_o    (req_valid[ClientAlloc]),
      .eval_req_ready_i    (req_ready[ClientAlloc]),
      .eval_req_o          (req[ClientAlloc]),
      .eval_rsp_valid_i    (rsp_valid),
      .eval_rsp_i          (rsp),
      .target_o            (target),
      .target_valid_o      (target_valid),
      .alloc_ratio_o       (alloc_ratio),
      .granted_sum_o       (granted_sum),
      .floor_conflict_o    (floor_conflict)
  );

`ifdef FORMAL
  // ==========================================================================
  // Environment
  // ==========================================================================
  // Proofs start in reset, which is the only reset
  logic first_cycle_q = 1'b1;
  logic rst_seen_q;
  logic leak_sent_q;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
    rst_seen_q    <= rst_ni;
    leak_sent_q   <= leak_req_valid_i;
  end

  m_reset_first: assume property (@(posedge clk_i) !first_cycle_q || !rst_ni);
  m_reset_once: assume property (@(posedge clk_i) first_cycle_q || rst_ni || !rst_seen_q);

  // Control periods are at least one interval long and the leakage unit
  // leaves the evaluator free within each, so a request of one run is taken
  // before the run after next starts and its response never carries that
  // run's generation. Here starts are 32 cycles apart at least and the
  // leakage unit requests in at most 16 cycles running.
  logic [4:0] since_start_q;
  logic [4:0] leak_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_start_q <= '0;
      leak_run_q    <= '0;
    end else begin
      if (start_i) begin
        since_start_q <= 5'd31;
      end else if (since_start_q != '0) begin
        since_start_q <= since_start_q - 5'd1;
      end
      leak_run_q <= leak_req_valid_i ? leak_run_q + 5'd1 : '0;
    end
  end

  m_start_spaced: assume property (@(posedge clk_i) !(start_i && (since_start_q != '0)));
  m_leak_burst: assume property (@(posedge clk_i) !(leak_req_valid_i && (leak_run_q >= 5'd16)));

  // The leakage unit is idle in reset. Without per-core rails it never
  // requests in two cycles running (a_req_spaced in mvp_leak_eval), and with
  // them its requests are left free.
  m_leak_reset: assume property (@(posedge clk_i) rst_ni || !leak_req_valid_i);
  m_leak_spaced: assume property (@(posedge clk_i)
      CORE_RAIL_EN || !(leak_sent_q && leak_req_valid_i));

  // ==========================================================================
  // Sequencer invariants
  // ==========================================================================
  phase_set_t     phase;
  slot_flags_t    slot_flags;
  alloc_context_e run_context;
  logic           eval_free;
  logic           freed_ready;
  logic           cost_idle;
  logic           weights_return;
  logic           weights_zero;

  assign phase          = u_budget_alloc.u_seq.phase_q;
  assign slot_flags     = u_budget_alloc.u_seq.slot_flags_q;
  assign run_context    = u_budget_alloc.u_seq.context_q;
  assign eval_free      = u_budget_alloc.u_seq.eval_free_i;
  assign freed_ready    = u_budget_alloc.u_seq.freed_ready_q;
  assign cost_idle      = u_budget_alloc.u_seq.cost_idle_i;
  assign weights_return = u_budget_alloc.u_seq.weights_return_i;
  assign weights_zero   = u_budget_alloc.u_seq.weights_zero_i;

  // Weight reciprocal of the run returned, or none needed. The sequencer's
  // own copy is left out of synthesis, so the proof keeps one.
  logic weights_none;
  logic weights_ready_q;

  assign weights_none = phase[PhasePrep] && slot_flags.prep_end && weights_zero;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weights_ready_q <= 1'b0;
    end else if (start_i) begin
      weights_ready_q <= 1'b0;
    end else if (weights_return || weights_none) begin
      weights_ready_q <= 1'b1;
    end
  end

  // The final check leaves the last step turn without a wait for the cost
  a_step_fit_drained: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(phase[PhaseStepFit] && slot_flags.turn_past) || cost_idle);

  if (!CORE_RAIL_EN) begin : g_shared_rail
    // Both reciprocals are posted without a check of the request register
    a_weights_post_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(phase[PhasePrep] && slot_flags.prep_end) || eval_free);
    a_freed_post_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(phase[PhaseRecip] && !freed_ready && slot_flags.zero) || eval_free);

    // The first split is entered without a wait for the weight reciprocal
    a_weights_back: assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(phase[PhaseBase] && (run_context != CtxMin)) || weights_ready_q);
  end else begin : g_core_rail
    // Table build: no cost is issued while the table is built, no request
    // overwrites one the evaluator has not taken, and the queue of entry
    // scales never holds more than its four entries
    logic       table_busy;
    logic       cost_issue;
    logic       request_load;
    logic       request_held;
    logic       table_push;
    logic       table_pop;
    logic       table_start;
    logic [2:0] table_queue_q;

    assign table_busy   = u_budget_alloc.htab_busy;
    assign cost_issue   = u_budget_alloc.u_cores.cost_issue;
    assign request_load = u_budget_alloc.request_load;
    assign request_held = req_valid[ClientAlloc] && !req_ready[ClientAlloc];
    assign table_push   = u_budget_alloc.g_volt.u_htable.exp_accept;
    assign table_pop    = u_budget_alloc.g_volt.u_htable.recip_return_i;
    assign table_start  = u_budget_alloc.g_volt.u_htable.build_start;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        table_queue_q <= '0;
      end else if (table_start) begin
        table_queue_q <= '0;
      end else begin
        table_queue_q <= table_queue_q + 3'(table_push) - 3'(table_pop);
      end
    end

    a_table_before_costs: assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(cost_issue && table_busy));
    a_request_kept: assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(request_load && request_held));
    a_table_queue: assert property (@(posedge clk_i) disable iff (!rst_ni)
        table_queue_q <= 3'd4);

    // ------------------------------------------------------------------------
    // Helper invariant for a_table_queue
    // ------------------------------------------------------------------------
    // Alone, pdr closes the queue bound only after walking much of the
    // 64-entry build, and how long that takes varies with the load. The entry
    // counts of the build are proved as one more assertion, and the bound
    // closes in the pass in which they hold.
    localparam int unsigned IndexW = $clog2(NumRatios) + 1;

    // Kind code of a table reciprocal in the allocator's request tag
    localparam logic [2:0] TableRecipKind = 3'd4;

    logic                generation;
    logic                build_q;
    logic                half_q;
    logic [         1:0] prime;
    logic [  IndexW-1:0] post_index;
    logic [  IndexW-1:0] write_index;
    logic [         1:0] stage;
    logic [EvalTagW-1:0] request_tag;
    logic [EvalTagW-1:0] s1_tag;
    logic [EvalTagW-1:0] s2_tag;
    logic [EvalTagW-1:0] rsp_tag;
    logic                request_slot;
    logic                s1_slot;
    logic                s2_slot;
    logic                rsp_slot;
    logic                request_recip;
    logic                s1_recip;
    logic                s2_recip;
    logic                rsp_recip;
    logic [         2:0] recips_in_flight;
    logic                old_requests_clear;
    logic                priming_clear;
    logic                queue_counted;
    logic                entries_counted;
    logic                recips_apart;

    assign generation  = u_budget_alloc.generation;
    assign build_q     = u_budget_alloc.g_volt.u_htable.build_q;
    assign half_q      = u_budget_alloc.g_volt.u_htable.half_q;
    assign prime       = u_budget_alloc.g_volt.u_htable.prime_q;
    assign post_index  = u_budget_alloc.g_volt.u_htable.post_index_q;
    assign write_index = u_budget_alloc.g_volt.u_htable.write_index_q;
    assign stage       = u_budget_alloc.g_volt.u_htable.stage_q;
    assign request_tag = u_budget_alloc.eval_req_q.tag;
    assign s1_tag      = u_func_eval.s1_meta_q.tag;
    assign s2_tag      = u_func_eval.s2_meta_q.tag;
    assign rsp_tag     = u_func_eval.rsp_q.tag;

    // Allocator requests in the request register and the evaluator stages
    assign request_slot = u_budget_alloc.eval_valid_q;
    assign s1_slot = u_func_eval.s1_valid_q && (u_func_eval.s1_meta_q.client == 1'(ClientAlloc));
    assign s2_slot = u_func_eval.s2_valid_q && (u_func_eval.s2_meta_q.client == 1'(ClientAlloc));
    assign rsp_slot = u_func_eval.rsp_valid_q && (u_func_eval.rsp_q.client == 1'(ClientAlloc));

    assign request_recip = request_slot && (request_tag == {generation, TableRecipKind});
    assign s1_recip      = s1_slot && (s1_tag == {generation, TableRecipKind});
    assign s2_recip      = s2_slot && (s2_tag == {generation, TableRecipKind});
    assign rsp_recip     = rsp_slot && (rsp_tag == {generation, TableRecipKind});

    assign recips_in_flight = 3'(request_recip) + 3'(s1_recip) + 3'(s2_recip) + 3'(rsp_recip);

    // A held request waits only behind leakage requests, so a request of the
    // previous run leaves the evaluator before the next start
    assign old_requests_clear = (leak_run_q <= 5'd16)
        && (!(request_slot && (request_tag[EvalTagW-1] != generation))
            || (6'(since_start_q) + 6'(leak_run_q) >= 6'd31))
        && (!(s1_slot && (s1_tag[EvalTagW-1] != generation)) || (since_start_q >= 5'd14))
        && (!(s2_slot && (s2_tag[EvalTagW-1] != generation)) || (since_start_q >= 5'd13))
        && (!(rsp_slot && (rsp_tag[EvalTagW-1] != generation)) || (since_start_q >= 5'd12));

    // Nothing is posted or returned while the build primes
    assign priming_clear = !build_q || ((prime != 2'd3)
        && ((prime == '0) || ((post_index == '0) && !half_q && (write_index == '0)
            && (stage == '0) && (table_queue_q == '0))));

    // Each queued scale waits for its reciprocal post or its response
    assign queue_counted = (table_queue_q == 3'(build_q && half_q) + recips_in_flight)
        && (build_q || (table_queue_q == '0));

    // Every posted entry is queued, in the result stages or written
    assign entries_counted = !build_q
        || ((post_index <= IndexW'(NumRatios)) && (write_index <= post_index)
            && (post_index == write_index + IndexW'(table_queue_q) + IndexW'(stage[0])
                + IndexW'(stage[1])));

    // An exponent post lies between two reciprocal posts
    assign recips_apart = !(request_recip && s1_recip) && !(s1_recip && s2_recip)
        && !(s2_recip && rsp_recip) && !(request_recip && build_q && half_q);

    a_table_build_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
        old_requests_clear && priming_clear && queue_counted && entries_counted && recips_apart);
  end

  // The assumptions leave runs that reach the weight reciprocal's post and
  // the floor context. The other conditions lie too deep for a cover run, and
  // the unit testbench counts them.
  c_weights_post: cover property (@(posedge clk_i) disable iff (!rst_ni)
      phase[PhasePrep] && slot_flags.prep_end);
  c_floor_base: cover property (@(posedge clk_i) disable iff (!rst_ni)
      phase[PhaseBase] && (run_context == CtxFloor));
`endif

endmodule
