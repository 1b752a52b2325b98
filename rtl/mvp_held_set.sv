// ============================================================================
// mvp_held_set.sv : interval results held for the control period
// ============================================================================

module mvp_held_set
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
    input  logic                         boundary_i,
    input  core_est_t    [NUM_CORES-1:0] est_i,
    input  power_t       [NUM_CORES-1:0] leak_power_i,
    input  current_t     [NUM_CORES-1:0] current_i,
    input  power_t       [NUM_CORES-1:0] temp_factor_i,
    input  vcode_t                       rail_code_i,
    input  vcode_t                       rail_floor_i,
    input  power_t                       pkg_power_i,
    input  current_t                     pkg_current_i,
    input  power_t                       short_avg_i,
    input  power_t                       long_avg_i,
    input  temp_filt_t                   max_temp_i,
    output held_set_t                    held_o,
    output core_result_t [NUM_CORES-1:0] core_result_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Copy at the boundary
  // ==========================================================================
  core_result_t [NUM_CORES-1:0] core_d;
  core_result_t [NUM_CORES-1:0] core_q;
  power_t                       pkg_power_q;
  current_t                     pkg_current_q;
  power_t                       short_avg_q;
  power_t                       long_avg_q;
  temp_filt_t                   max_temp_q;
  vcode_t                       rail_q;
  vcode_t                       rail_floor_q;
  logic                         clk_held;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    assign core_d[core] = '{
            act_sum: est_i[core].act_sum,
            dyn_power: est_i[core].dyn_power,
            leak_power: leak_power_i[core],
            current: current_i[core],
            temp_factor: temp_factor_i[core],
            stale: est_i[core].stale,
            ratio: est_i[core].ratio
        };
  end

  mvp_clock_gate u_gate_held (
      .clk_i    (clk_i),
      .en_i     (boundary_i),
      .test_en_i(1'b0),
      .clk_o    (clk_held)
  );

  always_ff @(posedge clk_held or negedge rst_ni) begin
    if (!rst_ni) begin
      core_q        <= '0;
      pkg_power_q   <= '0;
      pkg_current_q <= '0;
      short_avg_q   <= '0;
      long_avg_q    <= '0;
      max_temp_q    <= '0;
      rail_q        <= '0;
      rail_floor_q  <= '0;
    end else begin
      core_q        <= core_d;
      pkg_power_q   <= pkg_power_i;
      pkg_current_q <= pkg_current_i;
      short_avg_q   <= short_avg_i;
      long_avg_q    <= long_avg_i;
      max_temp_q    <= max_temp_i;
      rail_q        <= rail_code_i;
      rail_floor_q  <= rail_floor_i;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    held_o             = '0;
    held_o.pkg_power   = pkg_power_q;
    held_o.pkg_current = pkg_current_q;
    held_o.short_avg   = short_avg_q;
    held_o.long_avg    = long_avg_q;
    held_o.max_temp    = max_temp_q;
    held_o.rail        = rail_q;
    held_o.rail_floor  = rail_floor_q;
    for (int core = 0; core < NUM_CORES; core++) begin
      held_o.core[core] = core_q[core];
    end
  end

  assign core_result_o = core_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `MVP_ASSERT(a_copy_on_boundary, boundary_i |=> core_q == $past(core_d) && pkg_power_q == $past
                                  (pkg_power_i) && rail_q == $past(rail_code_i)
                                  && max_temp_q == $past(max_temp_i), clk_i, rst_ni)
  `MVP_ASSERT(a_copy_package, boundary_i |=> pkg_current_q == $past(pkg_current_i)
                              && short_avg_q == $past(short_avg_i) && long_avg_q == $past
                              (long_avg_i) && rail_floor_q == $past(rail_floor_i), clk_i, rst_ni)
  `MVP_ASSERT(a_hold_between, !boundary_i |=> $stable(held_o), clk_i, rst_ni)
  `MVP_ASSERT(a_boundary_isolated, boundary_i |=> !boundary_i, clk_i, rst_ni)

endmodule
