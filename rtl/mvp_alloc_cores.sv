// ============================================================================
// mvp_alloc_cores.sv : allocator per-core state, costs and shares
// ============================================================================

module mvp_alloc_cores
  import mvp_pkg::*;
  import mvp_alloc_pkg::*;
#(
    parameter int unsigned NUM_CORES = 16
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
    // Of the held set only the activity sums and the leakage are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  held_set_t                      held_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  alloc_phase_e                   phase_i,
    input  alloc_context_e                 context_i,
    input  slot_t                          slot_i,
    input  bit_t                           bit_i,
    input  logic                           conflict_i,
    input  ratio_t                         ratio_min_i,
    input  ratio_t                         rmax_i,
    input  ratio_t                         rcap_i,
    input  table_count_t                   rho_i,
    input  logic                           code_load_i,
    input  vcode_t                         code_i,
    input  logic           [         15:0] power_scale_i,
    input  pool_t                          pool_i,
    input  logic           [         15:0] recip_weights_i,
    input  logic           [          3:0] exp_weights_i,
    input  logic           [         15:0] recip_freed_i,
    input  logic           [          3:0] exp_freed_i,
    input  power_t                         reserve_i,
    input  power_t                         budget_i,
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

  typedef struct packed {
    cost_kind_e kind;
    core_t      core;
    ratio_t     ratio;
  } cost_tag_t;

  localparam int unsigned CostTagW = $bits(cost_tag_t);
  localparam slot_t PrepFirst = slot_t'(PrepFirstCore);
  localparam slot_t PrepEnd = slot_t'(NUM_CORES + PrepFirstCore);
  localparam slot_t CoreSlots = slot_t'(NUM_CORES);
  localparam slot_t PairSlots = slot_t'(2 * NUM_CORES);
  localparam slot_t TurnEnd = slot_t'(FitTurn - 1);
  localparam core_t LastCore = core_t'(NUM_CORES - 1);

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

  mvp_clock_gate u_run_gate (
      .clk_i    (clk_i),
      .en_i     (run_active_i),
      .test_en_i(1'b0),
      .clk_o    (run_clk)
  );

  // Cap of a core: its clamped request, and in the final allocation also
  // the highest ratio legal at the chosen code
  function automatic ratio_t cap_of(input core_t core);
    ratio_t cap;
    cap = request_q[core];
    if ((context_i == CtxFinal) && (rcap_i < cap)) begin
      cap = rcap_i;
    end
    return cap;
  endfunction

  function automatic ratio_t base_of(input core_t core);
    ratio_t base;
    base = ((context_i == CtxMin) || conflict_i) ? ratio_min_i : floor_q[core];
    return ratio_min_of(base, cap_of(core));
  endfunction

  core_t  slot_core;
  core_t  pair_core;
  core_t  prep_core;
  ratio_t prep_request;
  ratio_t prep_floor;
  ratio_t rho_ratio;
  ratio_t candidate;

  assign slot_core = core_t'(slot_i);
  assign pair_core = core_t'(slot_i >> 1);
  assign prep_core = core_t'(slot_i - PrepFirst);
  assign prep_request = ratio_min_of(ratio_max_of(request_q[prep_core], ratio_min_i), rmax_i);
  assign prep_floor = ratio_min_of(ratio_max_of(floor_q[prep_core], ratio_min_i), prep_request);
  assign rho_ratio = rho_i[RatioW] ? '1 : rho_i[RatioW-1:0];
  assign candidate = ratio_q[(phase_i == PhaseStepFit) ? step_core_q : slot_core]
      | ratio_t'(1 << bit_i);

  // ==========================================================================
  // Datapaths
  // ==========================================================================
  logic             cost_issue;
  cost_tag_t        cost_issue_tag;
  logic             cost_issue_valid_q;
  cost_tag_t        cost_issue_tag_q;
  act_sum_t         cost_issue_sum_q;
  logic             cost_valid;
  logic             cost_used;
  cost_tag_t        cost_tag;
  power_t           cost;
  logic             cost_busy;

  logic             share_issue;
  logic      [ 7:0] share_weight;
  pool_t            share_pool;
  logic      [15:0] share_recip;
  logic      [ 3:0] share_exp;
  logic             share_ahead_valid;
  core_t            share_ahead_core;
  logic             share_valid;
  logic             share_used;
  core_t            share_core;
  pool_t            share;
  logic             share_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cost_issue_valid_q <= 1'b0;
    end else begin
      cost_issue_valid_q <= cost_issue;
    end
  end

  always_ff @(posedge run_clk) begin
    if (cost_issue) begin
      cost_issue_tag_q <= cost_issue_tag;
      cost_issue_sum_q <= held_i.core[cost_issue_tag.core].act_sum;
    end
  end

  // Results still in flight when a run is abandoned drain during the prep
  // phase, which outlasts both pipelines, and are dropped there.
  assign cost_used  = cost_valid && (phase_i inside {PhaseBase, PhaseCap, PhaseFit, PhaseStepFit});
  assign share_used = share_valid && (phase_i inside {PhaseShare1, PhaseShare2});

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
      .valid_o      (cost_valid),
      .tag_o        (cost_tag),
      .cost_o       (cost),
      .busy_o       (cost_busy)
  );

  mvp_alloc_share #(
      .TagW (IndexW),
      .PoolW(PoolW)
  ) u_share (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (share_issue),
      .tag_i        (slot_core),
      .weight_i     (share_weight),
      .pool_i       (share_pool),
      .recip_i      (share_recip),
      .exponent_i   (share_exp),
      .ahead_valid_o(share_ahead_valid),
      .ahead_tag_o  (share_ahead_core),
      .valid_o      (share_valid),
      .tag_o        (share_core),
      .share_o      (share),
      .busy_o       (share_busy)
  );

  // ==========================================================================
  // Issue
  // ==========================================================================
  always_comb begin
    cost_issue     = 1'b0;
    cost_issue_tag = '{kind: KindBase, core: slot_core, ratio: '0};
    share_issue    = 1'b0;
    share_weight   = weight_q[slot_core];
    share_pool     = pool_i;
    share_recip    = recip_weights_i;
    share_exp      = exp_weights_i;

    unique case (phase_i)
      PhaseBase: begin
        if (slot_i < CoreSlots) begin
          cost_issue           = 1'b1;
          cost_issue_tag.ratio = base_of(slot_core);
        end
      end

      // A trial also costs the lowest ratio that needs its code
      PhaseCap: begin
        if (context_i == CtxTrial) begin
          if (slot_i < PairSlots) begin
            cost_issue          = 1'b1;
            cost_issue_tag.core = pair_core;
            if (slot_i[0]) begin
              cost_issue_tag.kind  = KindRho;
              cost_issue_tag.ratio = rho_ratio;
            end else begin
              cost_issue_tag.kind  = KindCap;
              cost_issue_tag.ratio = cap_of(pair_core);
            end
          end
        end else if (slot_i < CoreSlots) begin
          cost_issue           = 1'b1;
          cost_issue_tag.kind  = KindCap;
          cost_issue_tag.ratio = cap_of(slot_core);
        end
      end

      PhaseFit: begin
        if ((slot_i < CoreSlots) && !capped_q[slot_core]) begin
          cost_issue           = 1'b1;
          cost_issue_tag.kind  = KindFit;
          cost_issue_tag.ratio = candidate;
        end
      end

      PhaseStepFit: begin
        if (slot_i == '0) begin
          cost_issue           = 1'b1;
          cost_issue_tag.kind  = KindFit;
          cost_issue_tag.core  = step_core_q;
          cost_issue_tag.ratio = candidate;
        end
      end

      PhaseShare1: begin
        share_issue = (slot_i < CoreSlots);
      end

      PhaseShare2: begin
        share_issue  = (slot_i < CoreSlots);
        share_weight = capped_q[slot_core] ? '0 : weight_q[slot_core];
        share_pool   = freed_q;
        share_recip  = recip_freed_i;
        share_exp    = exp_freed_i;
      end

      default: begin
      end
    endcase
  end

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
  target_t   share_base_q;
  power_t    share_aux_q;
  ratio_t    share_request_q;
  target_t   share_target;
  logic      share_yes;
  power_t    step_cost;
  cost_sum_t excess;

  assign cap_fits = target_t'(cost) <= target_q[cost_tag.core];

  // The core of a share is known a cycle before the share, so its target,
  // cost and request are read then. No core comes twice in a pass, so the
  // write of the share before cannot touch them.
  always_ff @(posedge run_clk) begin
    if (share_ahead_valid) begin
      share_base_q    <= target_q[share_ahead_core];
      share_aux_q     <= aux_q[share_ahead_core];
      share_request_q <= request_q[share_ahead_core];
    end
  end

  assign share_target = share_base_q + target_t'(share);
  assign share_yes = !rho_i[RatioW] && (rho_i[RatioW-1:0] <= share_request_q)
      && (target_t'(share_aux_q) <= share_target);
  assign step_cost = aux_q[step_core_q];
  assign excess = granted_q - cost_sum_t'(budget_i);
  assign step_fits_o = cost_sum_t'(step_cost) >= excess;
  assign step_last_o = (step_core_q == '0);

  always_comb begin
    if (phase_i == PhaseStepFit) begin
      fit_accept = (cost_tag.ratio <= step_cap_q);
    end else begin
      fit_accept = !capped_q[cost_tag.core] && (cost_tag.ratio <= cap_of(cost_tag.core));
    end
    fit_accept = fit_accept && cap_fits;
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
      target_index = share_core;
      target_value = share_target;
    end

    // A core that cannot cover the excess alone drops to ratio 0. The core
    // that can is searched again from ratio 0 under its reduced cost.
    if (phase_i == PhaseStep) begin
      aux_we      = 1'b1;
      aux_index   = step_core_q;
      aux_value   = '0;
      ratio_we    = 1'b1;
      ratio_value = '0;
      if (step_fits_o) begin
        target_we    = 1'b1;
        target_index = step_core_q;
        target_value = target_t'(cost_sum_t'(step_cost) - excess);
      end
    end
  end

  always_ff @(posedge run_clk) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      if (start_i) begin
        request_q[core] <= alloc_cfg_i[core].request;
        floor_q[core]   <= alloc_cfg_i[core].floor;
        weight_q[core]  <= alloc_cfg_i[core].weight;
      end else if ((phase_i == PhasePrep) && (slot_i == slot_t'(core) + PrepFirst)) begin
        request_q[core] <= prep_request;
        floor_q[core]   <= prep_floor;
      end
      if (target_we && (target_index == core_t'(core))) begin
        target_q[core] <= target_value;
      end
      if (aux_we && (aux_index == core_t'(core))) begin
        aux_q[core] <= aux_value;
      end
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
  always_ff @(posedge run_clk) begin
    // Leakage, weights and the highest floor
    if (phase_i == PhasePrep) begin
      if (slot_i == '0) begin
        leak_sum_q   <= '0;
        weight_sum_q <= '0;
        floor_max_q  <= '0;
      end else if ((slot_i >= PrepFirst) && (slot_i < PrepEnd)) begin
        leak_sum_q   <= leak_sum_q + leak_sum_t'(held_i.core[prep_core].leak_power);
        weight_sum_q <= weight_sum_q + weight_sum_t'(weight_q[prep_core]);
        floor_max_q  <= ratio_max_of(floor_max_q, prep_floor);
      end
    end

    // Base costs
    if (phase_i == PhaseSetup) begin
      cost_sum_q <= '0;
    end else if (cost_used && (cost_tag.kind == KindBase)) begin
      cost_sum_q <= cost_sum_q + cost_sum_t'(cost);
    end

    // Shares, and the budget freed by capped cores
    if ((phase_i == PhaseShare1) && (slot_i == '0) || (phase_i == PhaseShare2) && (slot_i == '0))
    begin
      share_total_q <= '0;
    end else if (share_used) begin
      share_total_q <= share_total_q + share;
    end
    if (phase_i == PhaseShare1) begin
      freed_q        <= '0;
      freed_weight_q <= '0;
    end else if (cost_used && (cost_tag.kind == KindCap)) begin
      if (cap_fits) begin
        freed_q <= freed_q + pool_t'(target_q[cost_tag.core] - target_t'(cost));
      end else begin
        freed_weight_q <= freed_weight_q + weight_sum_t'(weight_q[cost_tag.core]);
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
      if ((phase_i == PhaseFit) || (phase_i == PhaseSetup)) begin
        granted_q <= cost_sum_t'(reserve_i);
      end else if ((phase_i == PhaseSum) && (slot_i < CoreSlots)) begin
        granted_q <= granted_q + cost_sum_t'(aux_q[slot_core]);
      end else if (phase_i == PhaseStep) begin
        if (step_fits_o) begin
          step_cap_q <= ratio_q[step_core_q];
          step_old_q <= step_cost;
        end else begin
          granted_q   <= granted_q - cost_sum_t'(step_cost);
          step_core_q <= step_core_q - core_t'(1);
        end
      end else if ((phase_i == PhaseStepFit) && (slot_i > TurnEnd) && cost_idle_o) begin
        granted_q <= granted_q - cost_sum_t'(step_old_q) + cost_sum_t'(aux_q[step_core_q]);
      end
      if (phase_i == PhaseSum) begin
        step_core_q <= LastCore;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trial_yes_q <= 1'b0;
    end else if ((phase_i == PhaseCap) && (slot_i == '0)) begin
      trial_yes_q <= 1'b0;
    end else if ((phase_i == PhaseShare2) && share_used && share_yes) begin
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

  assign first_split_end  = (phase_i == PhaseShare1) && (slot_i >= CoreSlots) && !share_busy;
  assign second_split_end = (phase_i == PhaseShare2) && (slot_i >= CoreSlots) && !share_busy;
  assign fit_taken        = cost_used && (cost_tag.kind == KindFit) && (phase_i == PhaseFit);

  `MVP_ASSERT(a_cost_expected, cost_valid && (phase_i != PhasePrep) |-> cost_used, clk_i, rst_ni)
  `MVP_ASSERT(a_share_expected, share_valid && (phase_i != PhasePrep) |-> share_used, clk_i, rst_ni)
  `MVP_ASSERT(a_share_ahead_other_core,
              share_ahead_valid && share_valid |-> share_ahead_core != share_core, clk_i, rst_ni)
  `MVP_ASSERT(a_split_within_pool,
              first_split_end |-> (share_total_q < pool_i) || (share_total_q == '0), clk_i, rst_ni)
  `MVP_ASSERT(a_freed_within_pool,
              second_split_end |-> (share_total_q < freed_q) || (share_total_q == '0), clk_i,
              rst_ni)
  `MVP_ASSERT(a_fit_within_cap,
              fit_taken && fit_accept |-> cost_tag.ratio <= cap_of(cost_tag.core), clk_i, rst_ni)

endmodule
