// ============================================================================
// mvp_window_mon.sv : window averages, energy and peak-current throttle
// ============================================================================

module mvp_window_mon
  import mvp_pkg::*;
#(
    parameter bit CURRENT_LIMIT_EN = 1'b1,
    parameter bit CORE_RAIL_EN     = 1'b1
) (
    input  logic        clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cycle_t      cycle_i,
    // POWER_SCALE is the estimator's
    /* verilator lint_off UNUSEDSIGNAL */
    input  window_cfg_t window_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Ignored when the current limit is left out of the build
    /* verilator lint_off UNUSEDSIGNAL */
    input  current_t    peak_current_i,
    input  current_t    current_hyst_i,
    input  throttle_t   current_level_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  power_t      pkg_power_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  current_t    pkg_current_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cycle_t      busy_end_i,
    output power_t      pkg_power_o,
    output current_t    pkg_current_o,
    output power_t      short_avg_o,
    output power_t      long_avg_o,
    output energy_t     energy_o,
    output cycle_t      busy_end_o,
    output throttle_t   current_level_o,
    output logic        current_active_o,
    output logic        current_set_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned AvgFracW = 20;
  localparam int unsigned AvgW     = PowerW + AvgFracW;
  localparam int unsigned StepW    = AvgW + 1;
  localparam int unsigned HalfW    = EnergyW / 2;
  localparam int unsigned ShiftW   = 5;
  // verilog_format: on

  // verilog_format: off
  localparam cycle_t DiffCycle  = WindowCycle - cycle_t'(2);
  localparam cycle_t ShiftCycle = WindowCycle - cycle_t'(1);
  // verilog_format: on

  typedef logic [AvgW-1:0] avg_t;
  typedef logic signed [StepW-1:0] step_t;
  // verilog_format: off
  typedef logic [ShiftW-1:0] shift_t;
  typedef logic [HalfW-1:0]  half_t;
  // verilog_format: on

  localparam shift_t ShiftMax = shift_t'(AvgFracW);

  function automatic shift_t clamp_shift(shift_t shift);
    return (shift > ShiftMax) ? ShiftMax : shift;
  endfunction

  function automatic step_t avg_diff(power_t power, avg_t avg);
    return step_t'({1'b0, power, AvgFracW'(0)}) - step_t'({1'b0, avg});
  endfunction

  function automatic avg_t avg_next(avg_t avg, step_t step);
    return avg_t'(step_t'({1'b0, avg}) + step);
  endfunction

  // ==========================================================================
  // Schedule
  // ==========================================================================
  // The averages take three cycles (difference, shift, add) and the energy
  // counter two, so the package power must be final by cycle 558.
  logic sample_cycle;
  logic diff_cycle;
  logic shift_cycle;
  logic window_cycle;

  assign sample_cycle = (cycle_i == '0);
  assign diff_cycle   = (cycle_i == DiffCycle);
  assign shift_cycle  = (cycle_i == ShiftCycle);
  assign window_cycle = (cycle_i == WindowCycle);

  // ==========================================================================
  // Shifts sampled in cycle 0
  // ==========================================================================
  // The shifts belong to the interval, as POWER_SCALE and the leakage
  // settings do, so a WINDOW_CFG write in mid-interval applies from the next
  shift_t short_shift_q;
  shift_t long_shift_q;
  logic   clk_sample;

  mvp_clock_gate u_gate_sample (
      .clk_i    (clk_i),
      .en_i     (sample_cycle),
      .test_en_i(1'b0),
      .clk_o    (clk_sample)
  );

  always_ff @(posedge clk_sample) begin
    short_shift_q <= clamp_shift(window_cfg_i.short_shift);
    long_shift_q  <= clamp_shift(window_cfg_i.long_shift);
  end

  // ==========================================================================
  // Difference and shift
  // ==========================================================================
  step_t             short_step_q;
  step_t             long_step_q;
  logic    [HalfW:0] energy_low_q;
  avg_t              short_q;
  avg_t              long_q;
  energy_t           energy_q;
  logic              clk_work;

  mvp_clock_gate u_gate_work (
      .clk_i    (clk_i),
      .en_i     (diff_cycle || shift_cycle),
      .test_en_i(1'b0),
      .clk_o    (clk_work)
  );

  always_ff @(posedge clk_work) begin
    if (diff_cycle) begin
      short_step_q <= avg_diff(pkg_power_i, short_q);
      long_step_q  <= avg_diff(pkg_power_i, long_q);
    end else begin
      short_step_q <= short_step_q >>> short_shift_q;
      long_step_q  <= long_step_q >>> long_shift_q;
    end
  end

  // Low half of the energy add, carry into the high half next cycle
  always_ff @(posedge clk_work) begin
    if (shift_cycle) begin
      energy_low_q <= {1'b0, energy_q[HalfW-1:0]} + (HalfW + 1)'(pkg_power_i);
    end
  end

  // ==========================================================================
  // Window update
  // ==========================================================================
  power_t pkg_power_q;
  cycle_t busy_end_q;
  half_t  energy_high;
  logic   clk_update;

  assign energy_high = energy_q[EnergyW-1:HalfW] + half_t'(energy_low_q[HalfW]);

  mvp_clock_gate u_gate_update (
      .clk_i    (clk_i),
      .en_i     (window_cycle),
      .test_en_i(1'b0),
      .clk_o    (clk_update)
  );

  // Both energy halves change together, so a read pair never tears
  always_ff @(posedge clk_update or negedge rst_ni) begin
    if (!rst_ni) begin
      short_q     <= '0;
      long_q      <= '0;
      energy_q    <= '0;
      pkg_power_q <= '0;
      busy_end_q  <= '0;
    end else begin
      short_q     <= avg_next(short_q, short_step_q);
      long_q      <= avg_next(long_q, long_step_q);
      energy_q    <= {energy_high, energy_low_q[HalfW-1:0]};
      pkg_power_q <= pkg_power_i;
      busy_end_q  <= busy_end_i;
    end
  end

  assign pkg_power_o = pkg_power_q;
  assign short_avg_o = short_q[AvgW-1:AvgFracW];
  assign long_avg_o  = long_q[AvgW-1:AvgFracW];
  assign energy_o    = energy_q;
  assign busy_end_o  = busy_end_q;

  // ==========================================================================
  // Peak-current throttle
  // ==========================================================================
  if (CURRENT_LIMIT_EN) begin : g_current
    current_t threshold;
    logic     above_q;
    logic     below_q;
    logic     active_q;

    assign threshold = (peak_current_i > current_hyst_i) ? peak_current_i - current_hyst_i : '0;

    // Compares one cycle ahead of the update
    always_ff @(posedge clk_work) begin
      if (shift_cycle) begin
        above_q <= (pkg_current_i > peak_current_i);
        below_q <= (pkg_current_i < threshold);
      end
    end

    always_ff @(posedge clk_update or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q <= 1'b0;
      end else begin
        active_q <= active_q ? !below_q : above_q;
      end
    end

    assign current_active_o = active_q;
    assign current_level_o  = active_q ? current_level_i : '0;
    assign current_set_o    = window_cycle && !active_q && above_q;

    `MVP_ASSERT(a_current_on, window_cycle && pkg_current_i > peak_current_i |=> active_q, clk_i,
                rst_ni)
    `MVP_ASSERT(a_current_off, window_cycle && pkg_current_i < threshold |=> !active_q, clk_i,
                rst_ni)
    `MVP_ASSERT(a_current_hold, !window_cycle |=> $stable(active_q), clk_i, rst_ni)
  end else begin : g_no_current
    assign current_active_o = 1'b0;
    assign current_level_o  = '0;
    assign current_set_o    = 1'b0;
  end

  // Package current, which per-core rails keep without the current limit
  // because package power is formed from it
  if (CURRENT_LIMIT_EN || CORE_RAIL_EN) begin : g_current_copy
    current_t pkg_current_q;

    always_ff @(posedge clk_update or negedge rst_ni) begin
      if (!rst_ni) begin
        pkg_current_q <= '0;
      end else begin
        pkg_current_q <= pkg_current_i;
      end
    end

    assign pkg_current_o = pkg_current_q;
  end else begin : g_no_current_copy
    assign pkg_current_o = '0;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `MVP_ASSERT(a_power_final, shift_cycle || window_cycle |-> $stable(pkg_power_i), clk_i, rst_ni)
  `MVP_ASSERT(a_current_final, shift_cycle || window_cycle |-> $stable(pkg_current_i), clk_i,
              rst_ni)
  `MVP_ASSERT(a_energy_step, window_cycle |=> energy_q == $past(energy_q) + EnergyW'($past
                             (pkg_power_i)), clk_i, rst_ni)
  `MVP_ASSERT(a_energy_hold, !window_cycle |=> $stable(energy_q), clk_i, rst_ni)
`ifndef SYNTHESIS
  avg_t short_target;

  assign short_target = {pkg_power_i, AvgFracW'(0)};

  `MVP_ASSERT(a_short_between, window_cycle |=> (short_q >= $past(short_q) && short_q <= $past
                               (short_target)) || (short_q <= $past(short_q) && short_q >= $past
                               (short_target)), clk_i, rst_ni)
`endif

  // ==========================================================================
  // Cover points
  // ==========================================================================
`ifndef SYNTHESIS
  `MVP_COVER(c_energy_carry, energy_o[EnergyW-1:HalfW] != $past(energy_o[EnergyW-1:HalfW]), clk_i,
             rst_ni)

  if (CURRENT_LIMIT_EN) begin : g_current_cover
    `MVP_COVER(c_current_throttle_on, $rose(current_active_o), clk_i, rst_ni)
    `MVP_COVER(c_current_throttle_off, $fell(current_active_o), clk_i, rst_ni)
  end
`endif

endmodule
