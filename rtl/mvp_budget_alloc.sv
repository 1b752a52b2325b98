// ============================================================================
// mvp_budget_alloc.sv : package budget split and rail code search
// ============================================================================

module mvp_budget_alloc
  import mvp_pkg::*;
  import mvp_alloc_pkg::*;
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
    input  logic                        start_i,
    // Of the held set only the activity sums, leakage, temperature factors,
    // rail and rail floor are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  held_set_t                   held_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  alloc_cfg_t  [NUM_CORES-1:0] alloc_cfg_i,
    input  vf_group_t                   vf_active_i,
    input  logic        [         15:0] power_scale_i,
    input  logic        [         15:0] coef_v_i,
    // The leakage reference and table changes are read only with per-core
    // rails
    /* verilator lint_off UNUSEDSIGNAL */
    input  vcode_t                      v0_i,
    input  logic                        table_changed_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output power_t                      min_feasible_o,
    output logic                        min_feasible_valid_o,
    input  power_t                      budget_i,
    input  logic                        budget_valid_i,
    output logic                        eval_req_valid_o,
    input  logic                        eval_req_ready_i,
    output eval_req_t                   eval_req_o,
    input  logic                        eval_rsp_valid_i,
    input  eval_rsp_t                   eval_rsp_i,
    output target_set_t                 target_o,
    output logic                        target_valid_o,
    output ratio_t      [NUM_CORES-1:0] alloc_ratio_o,
    output power_t                      granted_sum_o,
    output logic                        floor_conflict_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Local types and constants
  // ==========================================================================
  localparam int unsigned SpareW = CostSumW + 2;

  typedef logic signed [SpareW-1:0] spare_t;

  // With per-core rails the leakage request carries the reciprocal of the
  // code under test instead
  typedef enum logic [2:0] {
    EvalLeak       = 3'd0,
    EvalWeights    = 3'd1,
    EvalFreed      = 3'd2,
    EvalTableExp   = 3'd3,
    EvalTableRecip = 3'd4
  } eval_kind_e;

  typedef struct packed {
    logic       generation;
    eval_kind_e kind;
  } eval_tag_t;

  if ((NUM_CORES < 2) || (NUM_CORES > MaxCores)) begin : g_num_cores_check
    $error("mvp_budget_alloc: NUM_CORES must be 2 to %0d", MaxCores);
  end

  // A negative remainder is clamped at zero, and with per-core rails a
  // remainder above the power range is clamped to it
  function automatic pool_t pool_of(input spare_t value);
    pool_t pool;
    pool = pool_t'(value);
    if (value < 0) begin
      pool = '0;
    end else if (CORE_RAIL_EN && (value > spare_t'((1 << PowerW) - 1))) begin
      pool = pool_t'((1 << PowerW) - 1);
    end
    return pool;
  endfunction

  function automatic power_t saturate_power(input cost_sum_t sum);
    return (sum[CostSumW-1:PowerW] != '0) ? '1 : sum[PowerW-1:0];
  endfunction

  // Position of the leading one of a weight sum
  function automatic logic [3:0] leading_one(input weight_sum_t sum);
    logic [3:0] position;
    position = '0;
    for (int b = 0; b < WeightSumW; b++) begin
      if (sum[b]) begin
        position = 4'(b);
      end
    end
    return position;
  endfunction

  // ==========================================================================
  // Run control
  // ==========================================================================
  logic           run_active;
  phase_set_t     phase;
  alloc_context_e run_context;
  slot_t          slot;
  slot_flags_t    slot_flags;
  bit_t           fit_bit;
  logic           generation;
  logic           conflict;
  vcode_t         code;
  logic           code_load;
  logic           leak_load;
  logic           eval_post;
  logic           mf_publish;
  logic           budget_load;
  logic           publish;

  assign publish = phase[PhasePublish] && !start_i;

  // ==========================================================================
  // Sampled inputs
  // ==========================================================================
  vf_group_t        vf_q;
  logic      [15:0] scale_q;
  logic      [15:0] coef_q;
  /* verilator lint_off UNUSEDSIGNAL */
  vcode_t           v0_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             sample_clk;
  logic             run_clk;

  mvp_clock_gate u_sample_gate (
      .clk_i    (clk_i),
      .en_i     (start_i),
      .test_en_i(1'b0),
      .clk_o    (sample_clk)
  );

  mvp_clock_gate u_run_gate (
      .clk_i    (clk_i),
      .en_i     (run_active),
      .test_en_i(1'b0),
      .clk_o    (run_clk)
  );

  always_ff @(posedge sample_clk) begin
    vf_q    <= vf_active_i;
    scale_q <= power_scale_i;
    coef_q  <= coef_v_i;
    v0_q    <= v0_i;
  end

  // ==========================================================================
  // Run data
  // ==========================================================================
  ratio_t                       rmax;
  table_count_t                 rho;
  ratio_t                       rcap;
  vcode_t                       code_lo;
  vcode_t                       code_floor;
  ratio_t                       ratio_lo;
  ratio_t                       search_ratio;
  vcode_t                       search_code;
  // Per-core-rail signals, tied off without the option
  /* verilator lint_off UNUSEDSIGNAL */
  htab_t        [NumRatios-1:0] htab;
  logic                         htab_busy;
  budget_cur_t                  budget_cur;
  logic                         budget_cur_valid;
  logic                         watts_over;
  logic                         div_start;
  logic                         div_done;
  power_t                       div_result;
  logic                         eval_free;
  logic                         table_exp_return;
  logic                         table_recip_return;
  logic                         htab_post;
  logic                         htab_post_recip;
  logic         [ EvalArgW-1:0] htab_post_arg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [         15:0] recip_weights_q;
  logic         [          3:0] exp_weights_q;
  logic         [         15:0] recip_freed_q;
  logic         [          3:0] exp_freed_q;
  cost_sum_t                    floor_cost_q;
  pool_t                        pool_q;
  power_t                       budget_q;

  // ==========================================================================
  // Per-core work and leakage reserve
  // ==========================================================================
  ratio_t       [NUM_CORES-1:0] ratio;
  logic                         cost_idle;
  logic                         share_idle;
  cost_sum_t                    cost_sum;
  pool_t                        freed;
  weight_sum_t                  freed_weight;
  logic                         trial_yes;
  cost_sum_t                    granted;
  logic                         step_fits;
  logic                         step_last;
  // The leakage sum is read only without per-core rails
  /* verilator lint_off UNUSEDSIGNAL */
  leak_sum_t                    leak_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  weight_sum_t                  weight_sum;
  ratio_t                       floor_max;
  logic         [ EvalArgW-1:0] leak_arg;
  logic                         leak_exp_valid;
  power_t                       reserve;
  logic                         reserve_valid;
  spare_t                       demand;
  spare_t                       charge;
  spare_t                       spare;

  // Budget less the demand of the base pass, the floor cost or the granted
  // sum, one phase at a time. With per-core rails the budget is the current
  // budget of the code under test, and the tests are made in watts.
  spare_t                       budget_base;
  logic                         granted_charge;

  assign demand         = spare_t'(cost_sum) + spare_t'(reserve);
  assign granted_charge = phase[PhaseSum] || (phase[PhaseDivide] && (run_context == CtxFinal));
  assign budget_base    = CORE_RAIL_EN ? spare_t'(budget_cur) : spare_t'(budget_q);

  always_comb begin
    charge = demand;
    if (phase[PhaseBudget]) begin
      charge = spare_t'(floor_cost_q);
    end
    if (granted_charge) begin
      charge = spare_t'(granted);
    end
  end

  assign spare = budget_base - charge;

  mvp_alloc_cores #(
      .NUM_CORES   (NUM_CORES),
      .CORE_RAIL_EN(CORE_RAIL_EN)
  ) u_cores (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .run_active_i   (run_active),
      .start_i        (start_i),
      .alloc_cfg_i    (alloc_cfg_i),
      .held_i         (held_i),
      .phase_i        (phase),
      .context_i      (run_context),
      .slot_i         (slot),
      .slot_flags_i   (slot_flags),
      .bit_i          (fit_bit),
      .conflict_i     (conflict),
      .ratio_min_i    (vf_q.ratio_min),
      .rmax_i         (rmax),
      .rcap_i         (rcap),
      .rho_i          (rho),
      .code_load_i    (code_load),
      .code_i         (code),
      .power_scale_i  (scale_q),
      .codes_i        (vf_q.codes),
      .guard_i        (vf_q.guard),
      .htab_i         (htab),
      .pool_i         (pool_q),
      .recip_weights_i(recip_weights_q),
      .exp_weights_i  (exp_weights_q),
      .recip_freed_i  (recip_freed_q),
      .exp_freed_i    (exp_freed_q),
      .reserve_i      (reserve),
      .budget_i       (CORE_RAIL_EN ? budget_cur : budget_cur_t'(budget_q)),
      .ratio_o        (ratio),
      .cost_idle_o    (cost_idle),
      .share_idle_o   (share_idle),
      .cost_sum_o     (cost_sum),
      .freed_o        (freed),
      .freed_weight_o (freed_weight),
      .trial_yes_o    (trial_yes),
      .granted_o      (granted),
      .step_fits_o    (step_fits),
      .step_last_o    (step_last),
      .leak_sum_o     (leak_sum),
      .weight_sum_o   (weight_sum),
      .floor_max_o    (floor_max)
  );

  // Leakage reserve at the code under test, or with per-core rails the
  // current budget, the watts compare and the rounding to watts
  if (CORE_RAIL_EN) begin : g_volt
    mvp_alloc_volt u_volt (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .run_active_i      (run_active),
        .load_i            (leak_load),
        .code_i            (code),
        .budget_i          (budget_q),
        .charge_i          (cost_sum_t'(charge)),
        .arg_o             (leak_arg),
        .recip_valid_i     (leak_exp_valid),
        .recip_i           (eval_rsp_i.result),
        .budget_cur_o      (budget_cur),
        .budget_cur_valid_o(budget_cur_valid),
        .over_o            (watts_over),
        .div_start_i       (div_start),
        .div_done_o        (div_done),
        .div_result_o      (div_result)
    );

    mvp_alloc_htable u_htable (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .start_i        (start_i),
        .table_changed_i(table_changed_i),
        .codes_i        (vf_q.codes),
        .guard_i        (vf_q.guard),
        .coef_v_i       (coef_q),
        .v0_i           (v0_q),
        .post_o         (htab_post),
        .post_recip_o   (htab_post_recip),
        .post_arg_o     (htab_post_arg),
        .post_ready_i   (eval_free || eval_req_ready_i),
        .exp_return_i   (table_exp_return),
        .recip_return_i (table_recip_return),
        .result_i       (eval_rsp_i.result),
        .busy_o         (htab_busy),
        .htab_o         (htab)
    );

    assign reserve       = '0;
    assign reserve_valid = budget_cur_valid;
  end else begin : g_leak
    mvp_alloc_leak #(
        .LeakSumW(LeakSumW)
    ) u_leak (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .load_i         (leak_load),
        .code_i         (code),
        .held_code_i    (held_i.rail),
        .coef_v_i       (coef_q),
        .leak_sum_i     (leak_sum),
        .arg_o          (leak_arg),
        .exp_valid_i    (leak_exp_valid),
        .exp_i          (eval_rsp_i.result),
        .reserve_o      (reserve),
        .reserve_valid_o(reserve_valid)
    );

    assign budget_cur       = '0;
    assign budget_cur_valid = 1'b0;
    assign watts_over       = 1'b0;
    assign div_done         = 1'b0;
    assign div_result       = '0;
    assign htab             = '0;
    assign htab_busy        = 1'b0;
    assign htab_post        = 1'b0;
    assign htab_post_recip  = 1'b0;
    assign htab_post_arg    = '0;
  end

  // ==========================================================================
  // Table counts
  // ==========================================================================
  mvp_alloc_table #(
      .CORE_RAIL_EN(CORE_RAIL_EN)
  ) u_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_active_i  (run_active),
      .vf_i          (vf_q),
      .phase_i       (phase),
      .context_i     (run_context),
      .slot_flags_i  (slot_flags),
      .code_i        (code),
      .floor_max_i   (floor_max),
      .rail_floor_i  (held_i.rail_floor),
      .search_ratio_i(search_ratio),
      .search_code_o (search_code),
      .ratio_lo_o    (ratio_lo),
      .rmax_o        (rmax),
      .rho_o         (rho),
      .rcap_o        (rcap),
      .code_lo_o     (code_lo),
      .code_floor_o  (code_floor)
  );

  // ==========================================================================
  // Weight normalization
  // ==========================================================================
  // The weight sum is normalized at the end of PhasePrep and the freed weight
  // in PhaseRecip, through one shifter. The fraction lies in [1, 2).
  weight_sum_t                norm_sum;
  logic        [         3:0] norm_position;
  logic        [EvalArgW-1:0] norm_mantissa;

  assign norm_sum      = phase[PhaseRecip] ? freed_weight : weight_sum;
  assign norm_position = leading_one(norm_sum);
  assign norm_mantissa = EvalArgW'({norm_sum, {EvalArgW{1'b0}}} >> norm_position);

  // ==========================================================================
  // Evaluator requests
  // ==========================================================================
  // One request register. A request of an abandoned run still goes out, and
  // the generation bit in its tag drops its response.
  logic             eval_valid_q;
  eval_req_t        eval_req_q;
  eval_req_t        eval_post_req;
  logic             eval_mine;
  eval_tag_t        eval_rsp_tag;
  logic             weights_return;
  logic             freed_return;
  logic             request_load;
  logic      [15:0] eval_less_one;

  assign eval_free = !eval_valid_q;
  assign eval_rsp_tag = eval_tag_t'(eval_rsp_i.tag);
  assign eval_mine = eval_rsp_valid_i && (eval_rsp_i.client == 1'(ClientAlloc))
      && (eval_rsp_tag.generation == generation);
  assign leak_exp_valid = eval_mine && (eval_rsp_tag.kind == EvalLeak);
  assign weights_return = eval_mine && (eval_rsp_tag.kind == EvalWeights);
  assign freed_return = eval_mine && (eval_rsp_tag.kind == EvalFreed);
  assign table_exp_return = eval_mine && (eval_rsp_tag.kind == EvalTableExp);
  assign table_recip_return = eval_mine && (eval_rsp_tag.kind == EvalTableRecip);

  // 1/1 returns 0x10000, whose low half less one is still the reciprocal
  // less one ulp
  assign eval_less_one = eval_rsp_i.result[15:0] - 16'd1;

  // Request of the phase that posts. The table build posts while the prep
  // phase waits for it.
  eval_kind_e table_kind;

  assign table_kind = htab_post_recip ? EvalTableRecip : EvalTableExp;

  always_comb begin
    eval_post_req = '{
        func: CORE_RAIL_EN ? FuncRecip : FuncExp2,
        arg: leak_arg,
        tag: eval_tag_t'{generation: generation, kind: EvalLeak}
    };
    if (phase[PhasePrep]) begin
      eval_post_req = '{
          func: FuncRecip,
          arg: norm_mantissa,
          tag: eval_tag_t'{generation: generation, kind: EvalWeights}
      };
    end
    if (phase[PhaseRecip]) begin
      eval_post_req = '{
          func: FuncRecip,
          arg: norm_mantissa,
          tag: eval_tag_t'{generation: generation, kind: EvalFreed}
      };
    end
    if (htab_post) begin
      eval_post_req = '{
          func: htab_post_recip ? FuncRecip : FuncExp2,
          arg: htab_post_arg,
          tag: eval_tag_t'{generation: generation, kind: table_kind}
      };
    end
  end

  // The table build refills the register in the cycle the evaluator takes
  // its request, so it posts one request a cycle
  assign request_load = eval_post || (htab_post && (eval_free || eval_req_ready_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_valid_q <= 1'b0;
    end else if (request_load) begin
      eval_valid_q <= 1'b1;
    end else if (eval_req_ready_i) begin
      eval_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge run_clk) begin
    if (request_load) begin
      eval_req_q <= eval_post_req;
    end
  end

  assign eval_req_valid_o = eval_valid_q;
  assign eval_req_o       = eval_req_q;

  // ==========================================================================
  // Sequence
  // ==========================================================================
  logic over_budget;
  logic weights_zero;
  logic freed_zero;

  assign over_budget  = CORE_RAIL_EN ? watts_over : (spare < 0);
  assign weights_zero = weight_sum == '0;
  assign freed_zero   = (freed_weight == '0) || (freed == '0);

  mvp_alloc_seq #(
      .NUM_CORES   (NUM_CORES),
      .CORE_RAIL_EN(CORE_RAIL_EN)
  ) u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .vmax_i          (vf_q.vmax),
      .code_lo_i       (code_lo),
      .code_floor_i    (code_floor),
      .ratio_lo_i      (ratio_lo),
      .rmax_i          (rmax),
      .search_code_i   (search_code),
      .search_ratio_o  (search_ratio),
      .htab_busy_i     (htab_busy),
      .div_done_i      (div_done),
      .div_start_o     (div_start),
      .budget_valid_i  (budget_valid_i),
      .over_budget_i   (over_budget),
      .cost_idle_i     (cost_idle),
      .share_idle_i    (share_idle),
      .reserve_valid_i (reserve_valid),
      .trial_yes_i     (trial_yes),
      .step_fits_i     (step_fits),
      .step_last_i     (step_last),
      .weights_zero_i  (weights_zero),
      .freed_zero_i    (freed_zero),
      .eval_free_i     (eval_free),
      .weights_return_i(weights_return),
      .freed_return_i  (freed_return),
      .run_active_o    (run_active),
      .phase_o         (phase),
      .context_o       (run_context),
      .slot_o          (slot),
      .slot_flags_o    (slot_flags),
      .bit_o           (fit_bit),
      .generation_o    (generation),
      .conflict_o      (conflict),
      .code_o          (code),
      .code_load_o     (code_load),
      .leak_load_o     (leak_load),
      .eval_post_o     (eval_post),
      .mf_publish_o    (mf_publish),
      .budget_load_o   (budget_load)
  );

  // ==========================================================================
  // Run data updates
  // ==========================================================================
  always_ff @(posedge run_clk) begin
    if (budget_load) begin
      budget_q <= budget_i;
    end

    // Weight sum exponent
    if (phase[PhasePrep] && slot_flags.prep_end) begin
      exp_weights_q <= norm_position;
      if (weights_zero) begin
        recip_weights_q <= '0;
      end
    end

    // Reciprocals less one ulp
    if (weights_return) begin
      recip_weights_q <= eval_less_one;
    end
    if (phase[PhaseCap] && slot_flags.zero) begin
      exp_freed_q   <= '0;
      recip_freed_q <= '0;
    end else if (phase[PhaseRecip] && slot_flags.zero) begin
      exp_freed_q <= norm_position;
    end else if (freed_return) begin
      recip_freed_q <= eval_less_one;
    end

    // Floor test and dynamic budget
    if (phase[PhaseBase] && !slot_flags.core && cost_idle && reserve_valid) begin
      if (run_context == CtxFloor) begin
        floor_cost_q <= cost_sum_t'(demand);
      end
      pool_q <= pool_of(spare);
    end
  end

  // ==========================================================================
  // Published results
  // ==========================================================================
  power_t                 min_feasible_q;
  ratio_t [NUM_CORES-1:0] target_ratio_q;
  power_t                 granted_sum_q;
  logic                   mf_valid_q;
  logic                   target_valid_q;
  logic                   floor_conflict_q;
  logic                   result_clk;

  mvp_clock_gate u_result_gate (
      .clk_i    (clk_i),
      .en_i     (publish || mf_publish),
      .test_en_i(1'b0),
      .clk_o    (result_clk)
  );

  always_ff @(posedge result_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      min_feasible_q <= '0;
      target_ratio_q <= '0;
      granted_sum_q  <= '0;
    end else begin
      if (mf_publish) begin
        min_feasible_q <= CORE_RAIL_EN ? div_result : saturate_power(cost_sum_t'(demand));
      end
      if (publish) begin
        target_ratio_q <= ratio;
        granted_sum_q  <= CORE_RAIL_EN ? div_result : saturate_power(granted);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mf_valid_q       <= 1'b0;
      target_valid_q   <= 1'b0;
      floor_conflict_q <= 1'b0;
    end else begin
      mf_valid_q       <= mf_publish;
      target_valid_q   <= publish;
      floor_conflict_q <= publish && conflict;
    end
  end

  assign min_feasible_o       = min_feasible_q;
  assign min_feasible_valid_o = mf_valid_q;
  assign target_valid_o       = target_valid_q;
  assign granted_sum_o        = granted_sum_q;
  assign floor_conflict_o     = floor_conflict_q;

  // Cores beyond NUM_CORES read target zero
  always_comb begin
    target_o = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      target_o.ratio[core] = target_ratio_q[core];
    end
  end

  assign alloc_ratio_o = target_ratio_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [2:0] eval_outstanding_q;
  logic       eval_accept;
  logic       eval_returned;

  assign eval_accept   = eval_req_valid_o && eval_req_ready_i;
  assign eval_returned = eval_rsp_valid_i && (eval_rsp_i.client == 1'(ClientAlloc));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_outstanding_q <= '0;
    end else begin
      eval_outstanding_q <= eval_outstanding_q + 3'(eval_accept) - 3'(eval_returned);
    end
  end

  `MVP_ASSERT(a_eval_hold, eval_req_valid_o && !eval_req_ready_i |=> eval_req_valid_o && $stable
                           (eval_req_o), clk_i, rst_ni)
  `MVP_ASSERT(a_eval_rsp_owned, eval_returned |-> eval_outstanding_q != '0, clk_i, rst_ni)
  if (CORE_RAIL_EN) begin : g_watts_check
    `MVP_ASSERT(a_granted_within_budget, publish |-> div_result <= budget_q, clk_i, rst_ni)
  end else begin : g_power_check
    logic granted_over;
    logic reserve_over;

    assign granted_over = granted > cost_sum_t'(budget_q);
    assign reserve_over = cost_sum_t'(reserve) > cost_sum_t'(budget_q);

    `MVP_ASSERT(a_granted_within_budget, publish && granted_over |-> reserve_over, clk_i, rst_ni)
  end
`endif

  // ==========================================================================
  // Cover points
  // ==========================================================================
`ifndef SYNTHESIS
  `MVP_COVER(c_floor_conflict, floor_conflict_o, clk_i, rst_ni)
`endif

endmodule
