// ============================================================================
// mvp_fv_alloc_waits.sv : allocator setup waits, bound into the sequencer
// ============================================================================

module mvp_fv_alloc_waits
  import mvp_alloc_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input phase_set_t     phase_i,
    input alloc_context_e context_i,
    input slot_flags_t    slot_flags_i,
    input logic           cost_idle_i,
    input logic           reserve_valid_i,
    input logic           settled_i,
    input logic           over_budget_i,
    input logic           weights_ready_i,
    input logic           freed_ready_i,
    input logic           eval_free_i
);

  // ==========================================================================
  // Wait conditions
  // ==========================================================================
  logic base_done;
  logic split_context;
  logic weights_decided;
  logic weights_wait;
  logic freed_post;
  logic freed_wait;

  // A trial or final context leaves its base pass for the first split, or
  // holds there for the weight reciprocal
  assign base_done = phase_i[PhaseBase] && !slot_flags_i.core && cost_idle_i && reserve_valid_i;
  assign split_context = (context_i == CtxFinal)
      || ((context_i == CtxTrial) && settled_i && !over_budget_i);
  assign weights_decided = base_done && split_context;
  assign weights_wait = weights_decided && !weights_ready_i;

  // The pool reciprocal is posted, or held for the request register
  assign freed_post = phase_i[PhaseRecip] && !freed_ready_i && slot_flags_i.zero;
  assign freed_wait = freed_post && !eval_free_i;

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifndef MVP_FV_REACH
  a_weights_wait_never :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !weights_wait);

  a_freed_wait_never :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !freed_wait);
`else
  // The reach tasks search with bmc3, which looks only for failing
  // assertions, so each decision point is stated as never reached and the
  // task expects that statement to fail
  a_weights_decided_never :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !weights_decided);

  a_freed_post_never :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !freed_post);
`endif

  c_weights_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) weights_wait);

  c_freed_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) freed_wait);

endmodule

bind mvp_alloc_seq mvp_fv_alloc_waits u_fv_waits (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .phase_i        (phase_q),
    .context_i      (context_q),
    .slot_flags_i   (slot_flags_q),
    .cost_idle_i    (cost_idle_i),
    .reserve_valid_i(reserve_valid_i),
    .settled_i      (settled),
    .over_budget_i  (over_budget_i),
    .weights_ready_i(weights_ready_q),
    .freed_ready_i  (freed_ready_q),
    .eval_free_i    (eval_free_i)
);
