// ============================================================================
// mvp_dvfs_targets.sv : clamped targets, goals and rail target
// ============================================================================

module mvp_dvfs_targets
  import mvp_pkg::*;
#(
    parameter int unsigned NUM_CORES = 16
) (
    input  logic                        clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        cfg_written_i,
    input  logic                        auto_mode_i,
    input  ratio_t      [NUM_CORES-1:0] sw_target_i,
    input  target_set_t                 auto_target_i,
    input  logic                        auto_target_valid_i,
    input  ratio_t                      ratio_min_i,
    input  ratio_t                      rmax_i,
    input  logic                        rmax_valid_i,
    input  ratio_t                      cap_i,
    input  logic                        limit_found_i,
    input  logic                        adopting_i,
    input  logic                        adopt_start_i,
    input  logic                        adopt_end_i,
    input  ratio_t      [NUM_CORES-1:0] core_ack_i,
    input  logic                        core_acked_i,
    input  vcode_t                      rail_code_i,
    input  logic                        cap_search_i,
    output ratio_t      [NUM_CORES-1:0] target_o,
    output ratio_t      [NUM_CORES-1:0] goal_o,
    output ratio_t                      top_o,
    output vcode_t                      rail_target_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Local constants
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned GroupSize   = 4;
  localparam int unsigned TreeWidth   = 4;
  localparam int unsigned PaddedCores = TreeWidth * GroupSize;
  // verilog_format: on

  if ((NUM_CORES < 2) || (NUM_CORES > PaddedCores)) begin : g_num_cores_check
    $error("mvp_dvfs_targets: NUM_CORES must be 2 to %0d", PaddedCores);
  end

  function automatic ratio_t ratio_max4(input ratio_t a, input ratio_t b, input ratio_t c,
                                        input ratio_t d);
    ratio_t ab;
    ratio_t cd;
    ab = (a > b) ? a : b;
    cd = (c > d) ? c : d;
    return (ab > cd) ? ab : cd;
  endfunction

  // ==========================================================================
  // Allocator targets
  // ==========================================================================
  ratio_t [NUM_CORES-1:0] auto_q;
  logic                   auto_clk;

  mvp_clock_gate u_auto_gate (
      .clk_i    (clk_i),
      .en_i     (auto_target_valid_i),
      .test_en_i(1'b0),
      .clk_o    (auto_clk)
  );

  always_ff @(posedge auto_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      auto_q <= {NUM_CORES{RatioMinReset}};
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        auto_q[core] <= auto_target_i.ratio[core];
      end
    end
  end

  // ==========================================================================
  // Load conditions
  // ==========================================================================
  // Each stage loads in the first cycle that shows a change of anything it
  // reads, so it holds what a register loaded in every cycle would hold. The
  // flags below are high in that cycle. The adoption flag resets to one, so
  // every stage also loads in the first cycle after reset.
  logic auto_loaded_q;
  logic limits_moved_q;
  logic adopt_moved_q;
  logic acks_moved_q;
  logic target_loaded_q;
  logic goal_loaded_q;
  logic top_loaded_q;
  logic target_load;
  logic goal_load;
  logic top_load;
  logic rail_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      auto_loaded_q   <= 1'b0;
      limits_moved_q  <= 1'b0;
      adopt_moved_q   <= 1'b1;
      acks_moved_q    <= 1'b0;
      target_loaded_q <= 1'b0;
      goal_loaded_q   <= 1'b0;
      top_loaded_q    <= 1'b0;
    end else begin
      auto_loaded_q   <= auto_target_valid_i;
      limits_moved_q  <= limit_found_i;
      adopt_moved_q   <= adopt_start_i || adopt_end_i;
      acks_moved_q    <= core_acked_i;
      target_loaded_q <= target_load;
      goal_loaded_q   <= goal_load;
      top_loaded_q    <= top_load;
    end
  end

  // The end of an adoption also changes the active group. The tree reads the
  // acknowledged ratios only while adopting, and the rail code reads the
  // search probe while the cap search runs.
  assign target_load = cfg_written_i || auto_loaded_q || limits_moved_q || adopt_moved_q;
  assign goal_load   = target_loaded_q;
  assign top_load    = goal_loaded_q || adopt_moved_q || (adopting_i && acks_moved_q);
  assign rail_load   = top_loaded_q || limits_moved_q || adopt_moved_q || cap_search_i;

  // ==========================================================================
  // Targets
  // ==========================================================================
  // Clamp to RATIO_MIN and RMAX, and to the cap while adopting. The cap
  // wins over RATIO_MIN, and RATIO_MIN is never above RMAX, so both bounds
  // are formed once for all cores.
  ratio_t [NUM_CORES-1:0] target_d;
  ratio_t [NUM_CORES-1:0] target_q;
  ratio_t [NUM_CORES-1:0] goal_q;
  ratio_t                 target_high;
  ratio_t                 target_low;
  logic                   target_clk;
  logic                   goal_clk;

  always_comb begin
    target_high = rmax_i;
    target_low  = ratio_min_i;
    if (adopting_i && (cap_i < target_high)) begin
      target_high = cap_i;
    end
    if (adopting_i && (cap_i < target_low)) begin
      target_low = cap_i;
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      target_d[core] = auto_mode_i ? auto_q[core] : sw_target_i[core];
      if (target_d[core] > target_high) begin
        target_d[core] = target_high;
      end
      if (target_d[core] < target_low) begin
        target_d[core] = target_low;
      end
    end
  end

  mvp_clock_gate u_target_gate (
      .clk_i    (clk_i),
      .en_i     (target_load),
      .test_en_i(1'b0),
      .clk_o    (target_clk)
  );

  always_ff @(posedge target_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q <= {NUM_CORES{BootRatio}};
    end else begin
      target_q <= target_d;
    end
  end

  // The goal is the target one cycle later, where the rules read it
  mvp_clock_gate u_goal_gate (
      .clk_i    (clk_i),
      .en_i     (goal_load),
      .test_en_i(1'b0),
      .clk_o    (goal_clk)
  );

  always_ff @(posedge goal_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      goal_q <= {NUM_CORES{BootRatio}};
    end else begin
      goal_q <= target_q;
    end
  end

  // ==========================================================================
  // Rail target
  // ==========================================================================
  // The highest goal, or while adopting the highest acknowledged ratio, from
  // a tree of four-input maxima, and its code from the table one register
  // later. Because the table is non-decreasing this is the largest code over
  // the cores.
  ratio_t [PaddedCores-1:0] tree_padded;
  ratio_t [  TreeWidth-1:0] group_top;
  ratio_t                   top_d;
  ratio_t                   top_q;
  vcode_t                   rail_target_q;
  logic                     top_clk;
  logic                     rail_clk;

  always_comb begin
    tree_padded = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      tree_padded[core] = adopting_i ? core_ack_i[core] : goal_q[core];
    end
    for (int group = 0; group < TreeWidth; group++) begin
      group_top[group] = ratio_max4(
        tree_padded[GroupSize*group],
        tree_padded[GroupSize*group+1],
        tree_padded[GroupSize*group+2],
        tree_padded[GroupSize*group+3]
      );
    end
    top_d = ratio_max4(group_top[0], group_top[1], group_top[2], group_top[3]);
  end

  mvp_clock_gate u_top_gate (
      .clk_i    (clk_i),
      .en_i     (top_load),
      .test_en_i(1'b0),
      .clk_o    (top_clk)
  );

  always_ff @(posedge top_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      top_q <= BootRatio;
    end else begin
      top_q <= top_d;
    end
  end

  mvp_clock_gate u_rail_gate (
      .clk_i    (clk_i),
      .en_i     (rail_load),
      .test_en_i(1'b0),
      .clk_o    (rail_clk)
  );

  always_ff @(posedge rail_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_target_q <= BootVcode;
    end else begin
      rail_target_q <= rail_code_i;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign target_o      = target_q;
  assign goal_o        = goal_q;
  assign top_o         = top_q;
  assign rail_target_o = rail_target_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_assert
    // The goal is the clamped target of the cycle before
    `MVP_ASSERT(a_goal_follows, 1'b1 |=> goal_q[core] == $past(target_q[core]), clk_i, rst_ni)
  end
`endif

  // ==========================================================================
  // Proof invariants
  // ==========================================================================
  // Named signal outside the SYNTHESIS guard, because Yosys reads the RTL
  // with SYNTHESIS defined and the proof wrappers assert it by name.
  // Synthesis removes it as unloaded. A stage that does not load already
  // holds its next value.
  logic stages_current;

  assign stages_current = (target_load || (target_q == target_d))
      && (goal_load || (goal_q == target_q))
      && (top_load || (top_q == top_d))
      && (rail_load || (rail_target_q == rail_code_i));

  `MVP_ASSERT(a_stages_current, stages_current, clk_i, rst_ni)

  // ==========================================================================
  // Cover points
  // ==========================================================================
`ifndef SYNTHESIS
  logic   [NUM_CORES-1:0] cover_clamp_high;
  logic   [NUM_CORES-1:0] cover_clamp_low;
  ratio_t [NUM_CORES-1:0] cover_request;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_cover
    assign cover_request[core]    = ({RatioW{auto_mode_i}} & auto_q[core]) |
        ({RatioW{!auto_mode_i}} & sw_target_i[core]);
    assign cover_clamp_high[core] = rmax_valid_i && (cover_request[core] > rmax_i);
    assign cover_clamp_low[core] = cover_request[core] < ratio_min_i;
  end

  // Requests outside the table limits
  `MVP_COVER(c_target_clamp_high, |cover_clamp_high, clk_i, rst_ni)
  `MVP_COVER(c_target_clamp_low, |cover_clamp_low, clk_i, rst_ni)
`endif

endmodule
