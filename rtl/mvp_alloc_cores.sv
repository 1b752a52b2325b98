// ============================================================================
// mvp_alloc_cores.sv : allocator per-core state, costs and shares
// ============================================================================

module mvp_alloc_cores
  import mvp_pkg::*;
  import mvp_alloc_pkg::*;
#(
    parameter int unsigned NUM_CORES    = 16,
    parameter bit          CORE_RAIL_EN = 1'b0
) (
    input  logic                           clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           run_active_i,
    input  logic                           start_i,
    input  alloc_cfg_t     [NUM_CORES-1:0] alloc_cfg_i,
    // Of the held set only the activity sums, the leakage and the temperature
    // factors are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  held_set_t                      held_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the phases and slot compares that drive per-core work are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  phase_set_t                     phase_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  alloc_context_e                 context_i,
    input  slot_t                          slot_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_flags_t                    slot_flags_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bit_t                           bit_i,
    input  logic                           conflict_i,
    input  ratio_t                         ratio_min_i,
    input  ratio_t                         rmax_i,
    input  ratio_t                         rcap_i,
    input  table_count_t                   rho_i,
    // The code under test is read only without per-core rails
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                           code_load_i,
    input  vcode_t                         code_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [         15:0] power_scale_i,
    // The table, guard and leakage current table are read only with
    // per-core rails
    /* verilator lint_off UNUSEDSIGNAL */
    input  vf_table_t                      codes_i,
    input  vcode_t                         guard_i,
    input  htab_t          [NumRatios-1:0] htab_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pool_t                          pool_i,
    input  logic           [         15:0] recip_weights_i,
    input  logic           [          3:0] exp_weights_i,
    input  logic           [         15:0] recip_freed_i,
    input  logic           [          3:0] exp_freed_i,
    input  power_t                         reserve_i,
    input  budget_cur_t                    budget_i,
    output ratio_t         [NUM_CORES-1:0] ratio_o,
    output logic                           cost_idle_o,
    output logic                           share_idle_o,
    output cost_sum_t                      cost_sum_o,
    output pool_t                          freed_o,
    output weight_sum_t                    freed_weight_o,
    output logic                           trial_yes_o,
    output cost_sum_t                      granted_o,
    output logic                           step_fits_o,
    output logic                           step_last_o,
    output leak_sum_t                      leak_sum_o,
    output weight_sum_t                    weight_sum_o,
    output ratio_t                         floor_max_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Local types and constants
  // ==========================================================================

  localparam int unsigned IndexW = $clog2(NUM_CORES);

  typedef logic [IndexW-1:0] core_t;

  typedef enum logic [1:0] {
    KindBase = 2'd0,
    KindCap  = 2'd1,
    KindRho  = 2'd2,
    KindFit  = 2'd3
  } cost_kind_e;

  // A fit carries its ratio tests, and a cap the weight it frees when it
  // does not fit, so neither is read back at the result
  typedef struct packed {
    cost_kind_e kind;
    core_t      core;
    ratio_t     ratio;
    logic       within_cap;
    logic       within_base;
    logic [7:0] weight;
  } cost_tag_t;

  // A trial core reaches the trial's ratio without a cost test when that
  // ratio is at or below its base or the core is capped at its request
  typedef struct packed {
    core_t core;
    logic  rho_fits;
    logic  rho_reached;
  } share_tag_t;

  // verilog_format: off
  localparam int unsigned CostTagW  = $bits(cost_tag_t);
  localparam int unsigned ShareTagW = $bits(share_tag_t);
  localparam slot_t PrepFirst       = slot_t'(PrepFirstCore);
  localparam core_t LastCore        = core_t'(NUM_CORES - 1);
  // verilog_format: on

  function automatic ratio_t ratio_min_of(input ratio_t a, input ratio_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic ratio_t ratio_max_of(input ratio_t a, input ratio_t b);
    return (a > b) ? a : b;
  endfunction

  // ==========================================================================
  // Per-core state
  // ==========================================================================
  ratio_t      [NUM_CORES-1:0]      request_q;
  ratio_t      [NUM_CORES-1:0]      floor_q;
  logic        [NUM_CORES-1:0][7:0] weight_q;
  target_t     [NUM_CORES-1:0]      target_q;
  power_t      [NUM_CORES-1:0]      aux_q;
  ratio_t      [NUM_CORES-1:0]      ratio_q;
  logic        [NUM_CORES-1:0]      capped_q;

  cost_sum_t                        cost_sum_q;
  pool_t                            freed_q;
  weight_sum_t                      freed_weight_q;
  pool_t                            share_total_q;
  logic                             trial_yes_q;
  cost_sum_t                        granted_q;
  core_t                            step_core_q;
  ratio_t                           step_cap_q;
  power_t                           step_old_q;
  leak_sum_t                        leak_sum_q;
  weight_sum_t                      weight_sum_q;
  ratio_t                           floor_max_q;
  logic                             run_clk;
  logic                             config_clk;

  mvp_clock_gate u_run_gate (
      .clk_i    (clk_i),
      .en_i     (run_active_i),
      .test_en_i(1'b0),
      .clk_o    (run_clk)
  );

  mvp_clock_gate u_config_gate (
      .clk_i    (clk_i),
      .en_i     (start_i),
      .test_en_i(1'b0),
      .clk_o    (config_clk)
  );

  // Requests and floors are kept as configured and clamped where they are
  // read, so the prep phase writes nothing back. The limits hold from the
  // first prep slot of a core to the end of the run.
  function automatic ratio_t clamp_request(input ratio_t request);
    return ratio_min_of(ratio_max_of(request, ratio_min_i), rmax_i);
  endfunction

  // Cap of a core: its clamped request, and in the final allocation also
  // the highest ratio legal at the chosen code
  function automatic ratio_t cap_of(input ratio_t request);
    return ((context_i == CtxFinal) && (rcap_i < request)) ? rcap_i : request;
  endfunction

  // ==========================================================================
  // Read ports
  // ==========================================================================
  // Every phase reads the state of one core at issue and at most one core
  // ahead of a result, so each field has a single read port on each side.
  // The final check reads the cost of its core on ports of its own, which
  // keeps the phase select out of the step-down arithmetic.
  core_t         slot_core;
  core_t         pair_core;
  core_t         prep_core;
  core_t         issue_core;
  core_t         result_core;
  core_t         cost_ahead_core;
  core_t         share_ahead_core;

  ratio_t        issue_request;
  ratio_t        floor_raised;
  ratio_t        issue_floor;
  logic    [7:0] issue_weight;
  ratio_t        issue_ratio;
  logic          issue_capped;
  target_t       result_target;
  power_t        result_aux;

  assign slot_core = core_t'(slot_i);
  assign pair_core = core_t'(slot_i >> 1);
  assign prep_core = core_t'(slot_i - PrepFirst);

  always_comb begin
    issue_core = slot_core;
    if (phase_i[PhasePrep]) begin
      issue_core = prep_core;
    end
    if (phase_i[PhaseCap] && (context_i == CtxTrial)) begin
      issue_core = pair_core;
    end
    if (phase_i[PhaseStep] || phase_i[PhaseStepFit]) begin
      issue_core = step_core_q;
    end
  end

  always_comb begin
    result_core = cost_ahead_core;
    if (phase_i[PhaseShare1] || phase_i[PhaseShare2]) begin
      result_core = share_ahead_core;
    end
    if (phase_i[PhaseSum]) begin
      result_core = slot_core;
    end
  end

  assign issue_request = clamp_request(request_q[issue_core]);
  assign floor_raised  = ratio_max_of(floor_q[issue_core], ratio_min_i);
  assign issue_floor   = ratio_min_of(floor_raised, issue_request);
  assign issue_weight  = weight_q[issue_core];
  assign issue_ratio   = ratio_q[issue_core];
  assign issue_capped  = capped_q[issue_core];
  assign result_target = target_q[result_core];
  assign result_aux    = aux_q[result_core];

  // Issue values. The cap never exceeds the clamped request, so the base can
  // take the floor raised to the minimum ratio directly, which keeps a
  // compare off the issue path.
  ratio_t issue_lower;
  ratio_t issue_cap;
  ratio_t issue_base;
  ratio_t rho_ratio;
  ratio_t candidate;
  logic   rho_fits;
  logic   rho_reached;

  assign issue_cap   = cap_of(issue_request);
  assign issue_lower = ((context_i == CtxMin) || conflict_i) ? ratio_min_i : floor_raised;
  assign issue_base  = ratio_min_of(issue_lower, issue_cap);
  assign rho_ratio   = rho_i[RatioW] ? '1 : rho_i[RatioW-1:0];
  assign candidate   = issue_ratio | ratio_t'(1 << bit_i);
  assign rho_fits    = !rho_i[RatioW] && (rho_i[RatioW-1:0] <= issue_request);
  assign rho_reached = issue_capped || (rho_ratio <= issue_lower);

  // ==========================================================================
  // Datapaths
  // ==========================================================================
  logic              cost_issue;
  cost_tag_t         cost_issue_tag;
  logic              cost_issue_valid_q;
  logic              issue_clk;
  cost_tag_t         cost_issue_tag_q;
  act_sum_t          cost_issue_sum_q;
  /* verilator lint_off UNUSEDSIGNAL */
  power_t            cost_issue_theta_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              cost_ahead_valid;
  logic              cost_valid;
  logic              cost_used;
  cost_tag_t         cost_tag;
  power_t            cost;
  logic              cost_busy;

  logic              share_issue;
  logic              share_start;
  share_tag_t        share_issue_tag;
  logic       [ 7:0] share_weight;
  pool_t             share_pool;
  logic       [15:0] share_recip;
  logic       [ 3:0] share_exp;
  logic              share_ahead_valid;
  logic              share_valid;
  logic              share_used;
  share_tag_t        share_tag;
  pool_t             share;
  logic              share_busy;

  // Only the core of a tag is read ahead of its result
  /* verilator lint_off UNUSEDSIGNAL */
  cost_tag_t         cost_ahead_tag;
  share_tag_t        share_ahead_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cost_ahead_core  = cost_ahead_tag.core;
  assign share_ahead_core = share_ahead_tag.core;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cost_issue_valid_q <= 1'b0;
    end else begin
      cost_issue_valid_q <= cost_issue;
    end
  end

  mvp_clock_gate u_issue_gate (
      .clk_i    (clk_i),
      .en_i     (cost_issue),
      .test_en_i(1'b0),
      .clk_o    (issue_clk)
  );

  always_ff @(posedge issue_clk) begin
    cost_issue_tag_q <= cost_issue_tag;
    cost_issue_sum_q <= held_i.core[issue_core].act_sum;
  end

  if (CORE_RAIL_EN) begin : g_issue_theta
    always_ff @(posedge issue_clk) begin
      cost_issue_theta_q <= held_i.core[issue_core].temp_factor;
    end
  end else begin : g_no_issue_theta
    assign cost_issue_theta_q = '0;
  end

  // Results still in flight when a run is abandoned drain during the prep
  // phase, which outlasts both pipelines, and are dropped there.
  assign cost_used = cost_valid
      && (phase_i[PhaseBase] || phase_i[PhaseCap] || phase_i[PhaseFit] || phase_i[PhaseStepFit]);
  assign share_used = share_valid && (phase_i[PhaseShare1] || phase_i[PhaseShare2]);

  // Power at the code under test, or with per-core rails the current at the
  // core's own code
  if (CORE_RAIL_EN) begin : g_current
    mvp_alloc_current #(
        .TagW(CostTagW)
    ) u_current (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .codes_i      (codes_i),
        .guard_i      (guard_i),
        .power_scale_i(power_scale_i),
        .htab_i       (htab_i),
        .valid_i      (cost_issue_valid_q),
        .tag_i        (cost_issue_tag_q),
        .act_sum_i    (cost_issue_sum_q),
        .theta_i      (cost_issue_theta_q),
        .ratio_i      (cost_issue_tag_q.ratio),
        .ahead_valid_o(cost_ahead_valid),
        .ahead_tag_o  (cost_ahead_tag),
        .valid_o      (cost_valid),
        .tag_o        (cost_tag),
        .cost_o       (cost),
        .busy_o       (cost_busy)
    );
  end else begin : g_power
    mvp_alloc_cost #(
        .TagW(CostTagW)
    ) u_cost (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .code_load_i  (code_load_i),
        .code_i       (code_i),
        .power_scale_i(power_scale_i),
        .valid_i      (cost_issue_valid_q),
        .tag_i        (cost_issue_tag_q),
        .act_sum_i    (cost_issue_sum_q),
        .ratio_i      (cost_issue_tag_q.ratio),
        .ahead_valid_o(cost_ahead_valid),
        .ahead_tag_o  (cost_ahead_tag),
        .valid_o      (cost_valid),
        .tag_o        (cost_tag),
        .cost_o       (cost),
        .busy_o       (cost_busy)
    );
  end

  mvp_alloc_share #(
      .TagW (ShareTagW),
      .PoolW(PoolW)
  ) u_share (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (share_issue),
      .start_i      (share_start),
      .tag_i        (share_issue_tag),
      .weight_i     (share_weight),
      .pool_i       (share_pool),
      .recip_i      (share_recip),
      .exponent_i   (share_exp),
      .ahead_valid_o(share_ahead_valid),
      .ahead_tag_o  (share_ahead_tag),
      .valid_o      (share_valid),
      .tag_o        (share_tag),
      .share_o      (share),
      .busy_o       (share_busy)
  );

  // ==========================================================================
  // Issue
  // ==========================================================================
  always_comb begin
    cost_issue            = 1'b0;
    cost_issue_tag        = '0;
    cost_issue_tag.kind   = KindBase;
    cost_issue_tag.core   = issue_core;
    cost_issue_tag.weight = issue_weight;
    share_issue           = 1'b0;
    share_weight          = issue_weight;
    share_pool            = pool_i;
    share_recip           = recip_weights_i;
    share_exp             = exp_weights_i;

    if (phase_i[PhaseBase]) begin
      if (slot_flags_i.core) begin
        cost_issue           = 1'b1;
        cost_issue_tag.ratio = issue_base;
      end
    end

    // A trial also costs the lowest ratio that needs its code
    if (phase_i[PhaseCap]) begin
      if (context_i == CtxTrial) begin
        if (slot_flags_i.pair) begin
          cost_issue = 1'b1;
          if (slot_i[0]) begin
            cost_issue_tag.kind  = KindRho;
            cost_issue_tag.ratio = rho_ratio;
          end else begin
            cost_issue_tag.kind  = KindCap;
            cost_issue_tag.ratio = issue_cap;
          end
        end
      end else if (slot_flags_i.core) begin
        cost_issue           = 1'b1;
        cost_issue_tag.kind  = KindCap;
        cost_issue_tag.ratio = issue_cap;
      end
    end

    if (phase_i[PhaseFit]) begin
      if (slot_flags_i.core && !issue_capped) begin
        cost_issue                 = 1'b1;
        cost_issue_tag.kind        = KindFit;
        cost_issue_tag.ratio       = candidate;
        cost_issue_tag.within_cap  = (candidate <= issue_cap);
        // With the cap test, at or below the core's base ratio
        cost_issue_tag.within_base = (candidate <= issue_lower);
      end
    end

    if (phase_i[PhaseStepFit]) begin
      if (slot_flags_i.zero) begin
        cost_issue                = 1'b1;
        cost_issue_tag.kind       = KindFit;
        cost_issue_tag.ratio      = candidate;
        cost_issue_tag.within_cap = (candidate <= step_cap_q);
      end
    end

    if (phase_i[PhaseShare1]) begin
      share_issue = slot_flags_i.core;
    end

    if (phase_i[PhaseShare2]) begin
      share_issue  = slot_flags_i.core;
      share_weight = issue_capped ? '0 : issue_weight;
      share_pool   = freed_q;
      share_recip  = recip_freed_i;
      share_exp    = exp_freed_i;
    end
  end

  assign share_start     = share_issue && slot_flags_i.zero;
  assign share_issue_tag = '{core: slot_core, rho_fits: rho_fits, rho_reached: rho_reached};

  // ==========================================================================
  // Results
  // ==========================================================================
  logic      target_we;
  core_t     target_index;
  target_t   target_value;
  logic      aux_we;
  core_t     aux_index;
  power_t    aux_value;
  logic      ratio_we;
  ratio_t    ratio_value;
  logic      cap_fits;
  logic      fit_accept;
  logic      result_load;
  target_t   result_target_q;
  power_t    result_aux_q;
  target_t   share_target;
  logic      share_yes;
  core_t     step_next_core;
  logic      step_load;
  logic      step_clk;
  power_t    step_cost_q;
  cost_sum_t excess_q;
  power_t    fit_cost;

  // The target and cost of a core are read a cycle ahead of its result.
  // Targets are written only by base costs and shares, and the result
  // written in the cycle of such a read is always for another core.
  assign result_load = cost_ahead_valid || share_ahead_valid;

  always_ff @(posedge run_clk) begin
    if (result_load) begin
      result_target_q <= result_target;
      result_aux_q    <= result_aux;
    end
  end

  assign cap_fits = target_t'(cost) <= result_target_q;
  assign fit_accept = cost_tag.within_cap && (cap_fits || cost_tag.within_base);
  assign share_target = result_target_q + target_t'(share);
  assign share_yes      = share_tag.rho_fits
      && (share_tag.rho_reached || (target_t'(result_aux_q) <= share_target));
  assign step_fits_o = cost_sum_t'(step_cost_q) >= excess_q;
  assign step_last_o = (step_core_q == '0);

  // Final check operands, formed a cycle ahead of each step. No core's cost
  // is written in the sum phase, and a step writes only its own core, so the
  // next core's cost is final when it is read.
  assign step_next_core = phase_i[PhaseSum] ? LastCore : step_core_q - core_t'(1);
  assign step_load = phase_i[PhaseSum] || phase_i[PhaseStep];
  assign fit_cost = aux_q[step_core_q];

  mvp_clock_gate u_step_gate (
      .clk_i    (clk_i),
      .en_i     (step_load),
      .test_en_i(1'b0),
      .clk_o    (step_clk)
  );

  always_ff @(posedge step_clk) begin
    step_cost_q <= aux_q[step_next_core];
    if (phase_i[PhaseSum]) begin
      excess_q <= granted_q - budget_i;
    end else begin
      excess_q <= excess_q - cost_sum_t'(step_cost_q);
    end
  end

  always_comb begin
    target_we    = 1'b0;
    target_index = cost_tag.core;
    target_value = target_t'(cost);
    aux_we       = 1'b0;
    aux_index    = cost_tag.core;
    aux_value    = cost;
    ratio_we     = 1'b0;
    ratio_value  = cost_tag.ratio;

    if (cost_used) begin
      unique case (cost_tag.kind)
        KindBase: begin
          target_we = (context_i == CtxTrial) || (context_i == CtxFinal);
        end
        KindCap: begin
          if (context_i == CtxFinal) begin
            aux_we      = 1'b1;
            ratio_we    = 1'b1;
            aux_value   = cap_fits ? cost : '0;
            ratio_value = cap_fits ? cost_tag.ratio : '0;
          end
        end
        KindRho: begin
          aux_we = 1'b1;
        end
        KindFit: begin
          aux_we   = fit_accept;
          ratio_we = fit_accept;
        end
        default: begin
        end
      endcase
    end

    if (share_used) begin
      target_we    = 1'b1;
      target_index = share_tag.core;
      target_value = share_target;
    end

    // A core that cannot cover the excess alone drops to ratio 0. The core
    // that can is searched again from ratio 0 under its reduced cost.
    if (phase_i[PhaseStep]) begin
      aux_we      = 1'b1;
      aux_index   = step_core_q;
      aux_value   = '0;
      ratio_we    = 1'b1;
      ratio_value = '0;
      if (step_fits_o) begin
        target_we    = 1'b1;
        target_index = step_core_q;
        target_value = target_t'(cost_sum_t'(step_cost_q) - excess_q);
      end
    end
  end

  logic prep_write;

  assign prep_write = phase_i[PhasePrep] && slot_flags_i.prep_core;

  always_ff @(posedge config_clk) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      request_q[core] <= alloc_cfg_i[core].request;
      floor_q[core]   <= alloc_cfg_i[core].floor;
      weight_q[core]  <= alloc_cfg_i[core].weight;
    end
  end

  // Targets and costs of a core behind its own gates
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    logic    target_clk;
    logic    aux_clk;
    target_t target_core_q;
    power_t  aux_core_q;

    mvp_clock_gate u_target_gate (
        .clk_i    (clk_i),
        .en_i     (target_we && (target_index == core_t'(core))),
        .test_en_i(1'b0),
        .clk_o    (target_clk)
    );

    mvp_clock_gate u_aux_gate (
        .clk_i    (clk_i),
        .en_i     (aux_we && (aux_index == core_t'(core))),
        .test_en_i(1'b0),
        .clk_o    (aux_clk)
    );

    always_ff @(posedge target_clk) begin
      target_core_q <= target_value;
    end

    always_ff @(posedge aux_clk) begin
      aux_core_q <= aux_value;
    end

    assign target_q[core] = target_core_q;
    assign aux_q[core]    = aux_core_q;
  end

  always_ff @(posedge run_clk) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      if (ratio_we && (aux_index == core_t'(core))) begin
        ratio_q[core] <= ratio_value;
      end
      if (cost_used && (cost_tag.kind == KindCap) && (cost_tag.core == core_t'(core))) begin
        capped_q[core] <= cap_fits;
      end
    end
  end

  // ==========================================================================
  // Sums
  // ==========================================================================
  // With per-core rails a capped core can cost less than its base, so the
  // budget it frees can pass the power range. It is clamped there, as the
  // first split's is, which keeps every target within its width.
  localparam pool_t PowerMax = pool_t'((1 << PowerW) - 1);

  logic  [PoolW:0] freed_sum;
  pool_t           freed_next;

  assign freed_sum = (PoolW + 1)'(freed_q) + (PoolW + 1)'(result_target_q) - (PoolW + 1)'(cost);
  assign freed_next = (CORE_RAIL_EN && (freed_sum > (PoolW + 1)'(PowerMax))) ? PowerMax
      : pool_t'(freed_sum);

  always_ff @(posedge run_clk) begin
    // Leakage, weights and the highest floor
    if (phase_i[PhasePrep]) begin
      if (slot_flags_i.zero) begin
        leak_sum_q   <= '0;
        weight_sum_q <= '0;
        floor_max_q  <= '0;
      end else if (prep_write) begin
        leak_sum_q   <= leak_sum_q + leak_sum_t'(held_i.core[issue_core].leak_power);
        weight_sum_q <= weight_sum_q + weight_sum_t'(issue_weight);
        floor_max_q  <= ratio_max_of(floor_max_q, issue_floor);
      end
    end

    // Base costs
    if (phase_i[PhaseSetup]) begin
      cost_sum_q <= '0;
    end else if (cost_used && (cost_tag.kind == KindBase)) begin
      cost_sum_q <= cost_sum_q + cost_sum_t'(cost);
    end

    // Shares, and the budget freed by capped cores
    if ((phase_i[PhaseShare1] || phase_i[PhaseShare2]) && slot_flags_i.zero) begin
      share_total_q <= '0;
    end else if (share_used) begin
      share_total_q <= share_total_q + share;
    end
    if (phase_i[PhaseShare1]) begin
      freed_q        <= '0;
      freed_weight_q <= '0;
    end else if (cost_used && (cost_tag.kind == KindCap)) begin
      if (cap_fits) begin
        freed_q <= freed_next;
      end else begin
        freed_weight_q <= freed_weight_q + weight_sum_t'(cost_tag.weight);
      end
    end
  end

  // Granted sum and step-down
  // These registers are reset even though every run loads them before use.
  // Their update logic also reads their own old value, so a netlist started
  // from unknown state would otherwise keep an unknown bit and carry it into
  // the budget comparison that picks the next phase.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q   <= '0;
      step_cap_q  <= '0;
      step_old_q  <= '0;
      step_core_q <= '0;
    end else begin
      if (phase_i[PhaseFit] || phase_i[PhaseSetup]) begin
        granted_q <= cost_sum_t'(reserve_i);
      end else if (phase_i[PhaseSum] && slot_flags_i.core) begin
        granted_q <= granted_q + cost_sum_t'(result_aux);
      end else if (phase_i[PhaseStep]) begin
        if (step_fits_o) begin
          step_cap_q <= issue_ratio;
          step_old_q <= step_cost_q;
        end else begin
          granted_q   <= granted_q - cost_sum_t'(step_cost_q);
          step_core_q <= step_core_q - core_t'(1);
        end
      end else if (phase_i[PhaseStepFit] && slot_flags_i.turn_past && cost_idle_o) begin
        granted_q <= granted_q - cost_sum_t'(step_old_q) + cost_sum_t'(fit_cost);
      end
      if (phase_i[PhaseSum]) begin
        step_core_q <= LastCore;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trial_yes_q <= 1'b0;
    end else if (phase_i[PhaseCap] && slot_flags_i.zero) begin
      trial_yes_q <= 1'b0;
    end else if (phase_i[PhaseShare2] && share_used && share_yes) begin
      trial_yes_q <= 1'b1;
    end
  end

  assign ratio_o        = ratio_q;
  assign cost_idle_o    = !cost_issue_valid_q && !cost_busy;
  assign share_idle_o   = !share_busy;
  assign cost_sum_o     = cost_sum_q;
  assign freed_o        = freed_q;
  assign freed_weight_o = freed_weight_q;
  assign trial_yes_o    = trial_yes_q;
  assign granted_o      = granted_q;
  assign leak_sum_o     = leak_sum_q;
  assign weight_sum_o   = weight_sum_q;
  assign floor_max_o    = floor_max_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic first_split_end;
  logic second_split_end;
  logic fit_taken;

  assign first_split_end  = phase_i[PhaseShare1] && !slot_flags_i.core && !share_busy;
  assign second_split_end = phase_i[PhaseShare2] && !slot_flags_i.core && !share_busy;
  assign fit_taken        = cost_used && (cost_tag.kind == KindFit) && phase_i[PhaseFit];

`ifndef SYNTHESIS
  ratio_t fit_cap;
  ratio_t share_request;
  logic   fit_within_cap;
  logic   ahead_written;
  logic   cost_tag_target;
  logic   cost_target_current;
  logic   cap_weight_current;
  logic   share_state_current;
  logic   share_rho_current;
  logic   step_operands_current;
  ratio_t sum_lower;
  ratio_t sum_base;
  logic   sum_core_bounded;

  assign fit_cap = cap_of(clamp_request(request_q[cost_tag.core]));
  assign share_request = clamp_request(request_q[share_tag.core]);
  assign fit_within_cap = !capped_q[cost_tag.core] && (cost_tag.ratio <= fit_cap);
  assign ahead_written = target_we && (target_index == result_core);
  assign cost_tag_target = cost_tag.kind inside {KindCap, KindFit};
  assign cost_target_current = result_target_q == target_q[cost_tag.core];
  assign cap_weight_current = cost_tag.weight == weight_q[cost_tag.core];
  assign share_state_current = (result_target_q == target_q[share_tag.core])
      && (result_aux_q == aux_q[share_tag.core]);
  assign share_rho_current = share_tag.rho_fits
      == (!rho_i[RatioW] && (rho_i[RatioW-1:0] <= share_request));
  assign step_operands_current = (step_cost_q == aux_q[step_core_q])
      && (excess_q == granted_q - budget_i);

  // Base ratio, ratio and cost of the core in the sum phase
  assign sum_lower = conflict_i ? ratio_min_i : ratio_max_of(floor_q[slot_core], ratio_min_i);
  assign sum_base = ratio_min_of(sum_lower, cap_of(clamp_request(request_q[slot_core])));
  assign sum_core_bounded = (ratio_q[slot_core] >= sum_base)
      && (target_t'(aux_q[slot_core]) <= target_q[slot_core]);
`endif

  `MVP_ASSERT(a_cost_expected, cost_valid && !phase_i[PhasePrep] |-> cost_used, clk_i, rst_ni)
  `MVP_ASSERT(a_share_expected, share_valid && !phase_i[PhasePrep] |-> share_used, clk_i, rst_ni)
  `MVP_ASSERT(a_share_ahead_other_core,
              share_ahead_valid && share_valid |-> share_ahead_core != share_tag.core, clk_i,
              rst_ni)
  `MVP_ASSERT(a_split_within_pool,
              first_split_end |-> (share_total_q < pool_i) || (share_total_q == '0), clk_i, rst_ni)
  `MVP_ASSERT(a_freed_within_pool,
              second_split_end |-> (share_total_q < freed_q) || (share_total_q == '0), clk_i,
              rst_ni)
  `MVP_ASSERT(a_fit_within_cap, fit_taken && fit_accept |-> fit_within_cap, clk_i, rst_ni)

  // Costs can fall as the ratio rises. The base test keeps each fitted ratio
  // at or above its base, and the ratio still ends at a cost within target.
  `MVP_ASSERT(a_fit_base_and_target, phase_i[PhaseSum] && slot_flags_i.core |-> sum_core_bounded,
              clk_i, rst_ni)

  // Values read ahead or carried in a tag still match the state at the result
  `MVP_ASSERT(a_ahead_not_written, result_load && !phase_i[PhasePrep] |-> !ahead_written, clk_i,
              rst_ni)
  `MVP_ASSERT(a_cost_target_current, cost_used && cost_tag_target |-> cost_target_current, clk_i,
              rst_ni)
  `MVP_ASSERT(a_cap_weight_current, cost_used && (cost_tag.kind == KindCap) |-> cap_weight_current,
              clk_i, rst_ni)
  `MVP_ASSERT(a_step_operands_current, phase_i[PhaseStep] |-> step_operands_current, clk_i, rst_ni)
  `MVP_ASSERT(a_step_fit_core,
              cost_ahead_valid && phase_i[PhaseStepFit] |-> cost_ahead_core == step_core_q, clk_i,
              rst_ni)
  `MVP_ASSERT(a_share_state_current, share_used |-> share_state_current, clk_i, rst_ni)
  `MVP_ASSERT(a_share_rho_current, share_used && phase_i[PhaseShare2] |-> share_rho_current, clk_i,
              rst_ni)

endmodule
