// ============================================================================
// tb_alloc_top.sv : allocator with the function evaluator, for C++
// ============================================================================

module tb_alloc_top
  import mvp_pkg::*;
  import mvp_alloc_pkg::*;
#(
    parameter int unsigned NUM_CORES    = 16,
    parameter bit          CORE_RAIL_EN = 1'b0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  held_set_t                   held_i,
    input  alloc_cfg_t  [NUM_CORES-1:0] alloc_cfg_i,
    input  vf_group_t                   vf_active_i,
    input  logic        [         15:0] power_scale_i,
    input  logic        [         15:0] coef_v_i,
    input  vcode_t                      v0_i,
    input  logic                        table_changed_i,
    output power_t                      min_feasible_o,
    output logic                        min_feasible_valid_o,
    input  power_t                      budget_i,
    input  logic                        budget_valid_i,
    output target_set_t                 target_o,
    output logic                        target_valid_o,
    output ratio_t      [NUM_CORES-1:0] alloc_ratio_o,
    output power_t                      granted_sum_o,
    output logic                        floor_conflict_o,
    input  logic                        leak_req_valid_i,
    input  eval_req_t                   leak_req_i,
    output logic                        alloc_req_valid_o,
    output logic                        alloc_req_ready_o,
    output eval_req_t                   alloc_req_o,
    output logic                        rsp_valid_o,
    output eval_rsp_t                   rsp_o,
    output logic        [          3:0] seq_checks_o,
    output logic                        htab_busy_o,
    output htab_t       [ NumRatios-1:0] htab_o,
    output logic                        mf_done_o
);

  logic      [EvalClients-1:0] req_valid;
  logic      [EvalClients-1:0] req_ready;
  eval_req_t [EvalClients-1:0] req;

  // Evaluator clients
  assign req_valid[ClientLeak]  = leak_req_valid_i;
  assign req[ClientLeak]        = leak_req_i;
  assign req_valid[ClientAlloc] = alloc_req_valid_o;
  assign req[ClientAlloc]       = alloc_req_o;
  assign alloc_req_ready_o      = req_ready[ClientAlloc];

  mvp_func_eval u_func_eval (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_i      (req),
      .rsp_valid_o(rsp_valid_o),
      .rsp_o      (rsp_o)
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
      .min_feasible_o      (min_feasible_o),
      .min_feasible_valid_o(min_feasible_valid_o),
      .budget_i            (budget_i),
      .budget_valid_i      (budget_valid_i),
      .eval_req_valid_o    (alloc_req_valid_o),
      .eval_req_ready_i    (req_ready[ClientAlloc]),
      .eval_req_o          (alloc_req_o),
      .eval_rsp_valid_i    (rsp_valid_o),
      .eval_rsp_i          (rsp_o),
      .target_o            (target_o),
      .target_valid_o      (target_valid_o),
      .alloc_ratio_o       (alloc_ratio_o),
      .granted_sum_o       (granted_sum_o),
      .floor_conflict_o    (floor_conflict_o)
  );

  // Conditions of the sequencer's timing assertions, counted by the bench:
  // the end of the prep phase, a base pass after the minimum context, the
  // pool reciprocal post and the end of the last step turn
  phase_set_t     seq_phase;
  slot_flags_t    seq_flags;
  alloc_context_e seq_context;

  assign seq_phase   = u_budget_alloc.u_seq.phase_q;
  assign seq_flags   = u_budget_alloc.u_seq.slot_flags_q;
  assign seq_context = u_budget_alloc.u_seq.context_q;

  assign seq_checks_o[0] = seq_phase[PhasePrep] && seq_flags.prep_end;
  assign seq_checks_o[1] = seq_phase[PhaseBase] && (seq_context != CtxMin);
  assign seq_checks_o[2] = seq_phase[PhaseRecip] && !u_budget_alloc.u_seq.freed_ready_q
      && seq_flags.zero;
  assign seq_checks_o[3] = seq_phase[PhaseStepFit] && seq_flags.turn_past;

  // Table build in progress, for the bench's count of builds
  assign htab_busy_o = u_budget_alloc.htab_busy;
  assign htab_o      = u_budget_alloc.htab;

  // MF computed, which with per-core rails precedes its fixed cycle
  assign mf_done_o = u_budget_alloc.u_seq.mf_done;

endmodule
