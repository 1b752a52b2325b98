// ============================================================================
// mvp_timebase.sv : interval and control-period strobes
// ============================================================================

module mvp_timebase
  import mvp_pkg::*;
#(
    parameter int unsigned INTERVAL = IntervalCycles
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic   [ 7:0] period_m1_i,
    output logic          interval_start_o,
    output logic          boundary_o,
    output cycle_t        cycle_o,
    output logic   [ 7:0] period_index_o,
    output logic   [15:0] interval_count_o
);

  `include "mvp_assert.svh"

  localparam cycle_t LastCycle = cycle_t'(INTERVAL - 1);

  cycle_t        cycle_q;
  logic   [ 7:0] period_index_q;
  logic   [15:0] interval_count_q;
  logic          last_cycle;
  logic          interval_clk;

  assign last_cycle = (cycle_q == LastCycle);

  // Cycle within the interval
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else if (last_cycle) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + cycle_t'(1);
    end
  end

  // Interval within the control period
  mvp_clock_gate u_interval_gate (
      .clk_i    (clk_i),
      .en_i     (last_cycle),
      .test_en_i(1'b0),
      .clk_o    (interval_clk)
  );

  always_ff @(posedge interval_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      period_index_q   <= '0;
      interval_count_q <= '0;
    end else begin
      interval_count_q <= interval_count_q + 16'd1;
      if (period_index_q >= period_m1_i) begin
        period_index_q <= '0;
      end else begin
        period_index_q <= period_index_q + 8'd1;
      end
    end
  end

  assign interval_start_o = (cycle_q == '0);
  assign boundary_o       = interval_start_o && (period_index_q == '0);
  assign cycle_o          = cycle_q;
  assign period_index_o   = period_index_q;
  assign interval_count_o = interval_count_q;

  `MVP_ASSERT(a_cycle_in_range, cycle_q <= LastCycle, clk_i, rst_ni)

endmodule
