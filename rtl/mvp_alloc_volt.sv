// ============================================================================
// mvp_alloc_volt.sv : allocator current budget and watts arithmetic
// ============================================================================

module mvp_alloc_volt
  import mvp_pkg::*;
  import mvp_alloc_pkg::*;
(
    input  logic                       clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       run_active_i,
    input  logic                       load_i,
    input  vcode_t                     code_i,
    input  power_t                     budget_i,
    input  cost_sum_t                  charge_i,
    output logic        [EvalArgW-1:0] arg_o,
    input  logic                       recip_valid_i,
    // The reciprocal never exceeds 1.0, whose low half less one is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [EvalResW-1:0] recip_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output budget_cur_t                budget_cur_o,
    output logic                       budget_cur_valid_o,
    output logic                       over_o,
    input  logic                       div_start_i,
    output logic                       div_done_o,
    output power_t                     div_result_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Local types and constants
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned PosW      = 3;
  localparam int unsigned ByteW     = 8;
  localparam int unsigned PartialW  = Budget200W + ByteW;
  localparam int unsigned ProductW  = Budget200W + EvalArgW;
  localparam int unsigned QuotientW = WattsW - 7;
  localparam int unsigned RemW      = 8;
  localparam int unsigned StepsW    = 4;
  localparam int unsigned Steps     = QuotientW / 2;
  localparam int unsigned Divisor   = 200;
  // verilog_format: on

  // verilog_format: off
  typedef logic [PosW-1:0]      pos_t;
  typedef logic [PartialW-1:0]  partial_t;
  typedef logic [ProductW-1:0]  product_t;
  typedef logic [QuotientW-1:0] quotient_t;
  typedef logic [RemW-1:0]      rem_t;
  typedef logic [StepsW-1:0]    steps_t;
  // verilog_format: on

  typedef struct packed {
    rem_t rem;
    logic bit_out;
  } div_step_t;

  function automatic pos_t leading_one(input vcode_t value);
    pos_t position;
    position = '0;
    for (int b = 0; b < VcodeW; b++) begin
      if (value[b]) begin
        position = pos_t'(b);
      end
    end
    return position;
  endfunction

  function automatic budget200_t times_200(input power_t value);
    return (budget200_t'(value) << 7) + (budget200_t'(value) << 6) + (budget200_t'(value) << 3);
  endfunction

  // One bit of a division by 200
  function automatic div_step_t div_step(input rem_t rem, input logic next_bit);
    logic      [RemW:0] wide;
    div_step_t          step;
    wide         = {rem, next_bit};
    step.bit_out = wide >= (RemW + 1)'(Divisor);
    step.rem     = rem_t'(step.bit_out ? wide - (RemW + 1)'(Divisor) : wide);
    return step;
  endfunction

  logic run_clk;

  mvp_clock_gate u_run_gate (
      .clk_i    (clk_i),
      .en_i     (run_active_i),
      .test_en_i(1'b0),
      .clk_o    (run_clk)
  );

  // ==========================================================================
  // Reciprocal argument of the code
  // ==========================================================================
  pos_t        position_q;
  logic [15:0] mantissa_q;

  always_ff @(posedge run_clk) begin
    if (load_i) begin
      position_q <= leading_one(code_i);
      mantissa_q <= 16'(({code_i, 16'd0}) >> leading_one(code_i));
    end
  end

  assign arg_o = mantissa_q;

  // ==========================================================================
  // Current budget
  // ==========================================================================
  // The budget times 200 is multiplied by the reciprocal less one ulp, a byte
  // of the reciprocal on each of two multipliers, and shifted down by the
  // code's position. Loading a new code drops a result still in flight.
  logic        [         2:0] valid_q;
  budget200_t                 budget200_q;
  logic        [EvalArgW-1:0] recip_less_q;
  partial_t                   low_q;
  partial_t                   high_q;
  product_t                   product_q;
  budget_cur_t                budget_cur_q;
  logic                       budget_cur_valid_q;
  logic                       pipe_clk;
  product_t                   shifted;

  assign shifted = product_q >> (EvalArgW + 32'(position_q));

  mvp_clock_gate u_pipe_gate (
      .clk_i    (clk_i),
      .en_i     (recip_valid_i || (|valid_q)),
      .test_en_i(1'b0),
      .clk_o    (pipe_clk)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q            <= '0;
      budget_cur_valid_q <= 1'b0;
    end else if (load_i) begin
      valid_q            <= '0;
      budget_cur_valid_q <= 1'b0;
    end else begin
      valid_q <= {valid_q[1:0], recip_valid_i};
      if (valid_q[2]) begin
        budget_cur_valid_q <= 1'b1;
      end
    end
  end

  // 1/1 returns 0x10000, whose low half less one is still the reciprocal
  // less one ulp
  always_ff @(posedge pipe_clk) begin
    if (recip_valid_i) begin
      budget200_q  <= times_200(budget_i);
      recip_less_q <= recip_i[EvalArgW-1:0] - EvalArgW'(1);
    end
    if (valid_q[0]) begin
      low_q  <= budget200_q * recip_less_q[ByteW-1:0];
      high_q <= budget200_q * recip_less_q[EvalArgW-1:ByteW];
    end
    if (valid_q[1]) begin
      product_q <= product_t'(low_q) + (product_t'(high_q) << ByteW);
    end
    if (valid_q[2]) begin
      budget_cur_q <= (shifted[ProductW-1:BudgetCurW] != '0) ? '1 : budget_cur_t'(shifted);
    end
  end

  assign budget_cur_o       = budget_cur_q;
  assign budget_cur_valid_o = budget_cur_valid_q;

  // ==========================================================================
  // Watts compare
  // ==========================================================================
  // Code times charge against 200 times the budget, registered twice, so it
  // holds two cycles after its operands settle. The product has its own
  // multiplier, so the charge from the sequencer reaches no register of the
  // current budget. It still holds in the cycle after the code's reciprocal,
  // which every test waits past, and the charge is final only after it.
  watts_t     watts_product;
  watts_t     watts_q;
  budget200_t limit_q;
  logic       over_q;

  assign watts_product = watts_t'(charge_i) * watts_t'(code_i);

  always_ff @(posedge run_clk) begin
    if (!valid_q[0]) begin
      watts_q <= watts_product;
    end
    limit_q <= times_200(budget_i);
    over_q  <= watts_q > watts_t'(limit_q);
  end

  assign over_o = over_q;

  // ==========================================================================
  // Watts rounded up to the power format
  // ==========================================================================
  // Two quotient bits a cycle. The top seven bits of the product are below
  // 200, so they start the remainder.
  rem_t                    rem_q;
  quotient_t               bits_q;
  quotient_t               quotient_q;
  steps_t                  steps_q;
  logic                    div_busy_q;
  logic                    div_done_q;
  div_step_t               first;
  div_step_t               second;
  logic      [QuotientW:0] rounded;

  assign first   = div_step(rem_q, bits_q[QuotientW-1]);
  assign second  = div_step(first.rem, bits_q[QuotientW-2]);
  assign rounded = (QuotientW + 1)'(quotient_q) + (QuotientW + 1)'(rem_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_busy_q <= 1'b0;
      div_done_q <= 1'b0;
      steps_q    <= '0;
    end else if (div_start_i) begin
      div_busy_q <= 1'b1;
      div_done_q <= 1'b0;
      steps_q    <= steps_t'(Steps);
    end else if (div_busy_q) begin
      steps_q <= steps_q - steps_t'(1);
      if (steps_q == steps_t'(1)) begin
        div_busy_q <= 1'b0;
        div_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge run_clk) begin
    if (div_start_i) begin
      rem_q      <= rem_t'(watts_q[WattsW-1:QuotientW]);
      bits_q     <= quotient_t'(watts_q);
      quotient_q <= '0;
    end else if (div_busy_q) begin
      rem_q      <= second.rem;
      bits_q     <= bits_q << 2;
      quotient_q <= {quotient_q[QuotientW-3:0], first.bit_out, second.bit_out};
    end
  end

  assign div_done_o   = div_done_q;
  assign div_result_o = (rounded[QuotientW:PowerW] != '0) ? '1 : rounded[PowerW-1:0];

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `MVP_ASSERT(a_one_budget, recip_valid_i |-> !(|valid_q), clk_i, rst_ni)
  `MVP_ASSERT(a_watts_top_below_divisor,
              div_start_i |-> 8'(watts_q[WattsW-1:QuotientW]) < 8'(Divisor), clk_i, rst_ni)
  `MVP_ASSERT(a_watts_loaded_before_divide, div_start_i |-> !$past(valid_q[0]), clk_i, rst_ni)

`ifndef SYNTHESIS
  // Watts against code times charge of the cycle before
  watts_t watts_reference_q;
  logic   watts_loaded_q;

  always_ff @(posedge clk_i) begin
    if (run_active_i) begin
      watts_reference_q <= watts_t'(code_i) * watts_t'(charge_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watts_loaded_q <= 1'b0;
    end else begin
      watts_loaded_q <= run_active_i && !valid_q[0];
    end
  end

  `MVP_ASSERT(a_watts_exact, watts_loaded_q |-> watts_q == watts_reference_q, clk_i, rst_ni)
`endif

endmodule
