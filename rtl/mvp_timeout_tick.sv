// ============================================================================
// mvp_timeout_tick.sv : tick prescaler shared by handshake timeouts
// ============================================================================

module mvp_timeout_tick
  import mvp_dvfs_pkg::*;
(
    input  logic        clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  timer_t      timeout_i,
    input  logic        count_i,
    output logic        tick_o,
    output tick_count_t tick_limit_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Local types and constants
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned TickShiftW   = 4;
  localparam int unsigned PrescaleW    = TimerW - TicksPerTimeoutW - 1;
  localparam int unsigned MaxTickLimit = 2 ** (TicksPerTimeoutW + 1);
  // verilog_format: on

  // verilog_format: off
  typedef logic [TickShiftW-1:0] tick_shift_t;
  typedef logic [PrescaleW-1:0]  prescale_t;
  // verilog_format: on

  // Position of the highest set bit
  function automatic tick_shift_t top_bit(input timer_t value);
    tick_shift_t position;
    position = '0;
    for (int bit_pos = 0; bit_pos < TimerW; bit_pos++) begin
      if (value[bit_pos]) begin
        position = tick_shift_t'(bit_pos);
      end
    end
    return position;
  endfunction

  // ==========================================================================
  // Tick size and limit
  // ==========================================================================
  tick_shift_t tick_shift;
  prescale_t   tick_mask;

  always_comb begin
    tick_shift = top_bit(timeout_i);
    tick_shift = (tick_shift > tick_shift_t'(TicksPerTimeoutW)) ?
        tick_shift - tick_shift_t'(TicksPerTimeoutW) : '0;
    tick_mask = ~(prescale_t'('1) << tick_shift);
    // Ticks in the timeout less one cycle, rounded up
    tick_limit_o = tick_count_t'(({1'b0, timeout_i} - (TimerW + 1)'(1) +
                                  (TimerW + 1)'(tick_mask)) >> tick_shift);
  end

  // ==========================================================================
  // Prescaler
  // ==========================================================================
  // Runs only while a handshake counts and restarts from zero, so the first
  // tick comes in the cycle the count starts
  prescale_t prescale_q;
  logic      prescale_run;
  logic      prescale_clk;

  assign prescale_run = (timeout_i != '0) && count_i;
  assign tick_o       = prescale_run && ((prescale_q & tick_mask) == '0);

  mvp_clock_gate u_prescale_gate (
      .clk_i    (clk_i),
      .en_i     (prescale_run || (prescale_q != '0)),
      .test_en_i(1'b0),
      .clk_o    (prescale_clk)
  );

  always_ff @(posedge prescale_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q <= '0;
    end else begin
      prescale_q <= prescale_run ? prescale_q + prescale_t'(1) : '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // The limit is at most 128 ticks, so an eight-bit count never wraps
  `MVP_ASSERT(a_limit_bounded, (timeout_i == '0) || (tick_limit_o <= tick_count_t'(MaxTickLimit)),
              clk_i, rst_ni)
`endif

endmodule
