// ============================================================================
// mvp_cap_ctrl.sv : power capping loops and cap throttle
// ============================================================================

module mvp_cap_ctrl
  import mvp_pkg::*;
(
    input  logic               clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses and the clock-gate enables read rst_ni,
    // which Verilator counts as a synchronous use beside the flop resets
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               start_i,
    input  power_t             min_feasible_i,
    input  power_t             short_avg_i,
    input  power_t             long_avg_i,
    input  temp_filt_t         max_temp_i,
    // The loops read no current limit field
    /* verilator lint_off UNUSEDSIGNAL */
    input  limit_group_t       limits_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output power_t             budget_o,
    output logic               budget_valid_o,
    output logic         [1:0] limiting_loop_o,
    output throttle_t          cap_level_o,
    output logic               cap_rise_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Local types and constants
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned NumLoops    = 3;
  localparam int unsigned LoopShort   = 0;
  localparam int unsigned LoopLong    = 1;
  localparam int unsigned LoopThermal = 2;
  // verilog_format: on

  // verilog_format: off
  localparam int unsigned DifferenceW = PowerW + 2;
  localparam int unsigned GainW       = 16;
  localparam int unsigned ErrorW      = 16;
  localparam int unsigned ProductW    = 32;
  localparam int unsigned OutputW     = 29;
  localparam int unsigned StepW       = 28;
  localparam int unsigned TrimW       = 29;
  localparam int unsigned TrimFracW   = 8;
  localparam int unsigned CutW        = 39;
  localparam int unsigned SlotW       = 4;
  // verilog_format: on

  typedef logic signed [DifferenceW-1:0] difference_t;
  typedef logic [GainW-1:0] gain_t;
  typedef logic signed [ErrorW-1:0] error_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [OutputW-1:0] output_t;
  typedef logic signed [StepW-1:0] step_t;
  typedef logic signed [TrimW-1:0] trim_t;
  typedef logic signed [TrimW:0] trim_sum_t;
  typedef logic signed [CutW-1:0] cut_t;
  // verilog_format: off
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [1:0]       loop_t;
  // verilog_format: on

  // Run schedule in cycles after start_i. The KI products are issued after
  // the KP products and a gap, so that they reach the step stage together
  // with the budget.
  // verilog_format: off
  localparam slot_t SlotKp              = 4'd1;
  localparam slot_t SlotKpProduct       = 4'd2;
  localparam slot_t SlotOutput          = 4'd3;
  localparam slot_t SlotMin             = 4'd6;
  localparam slot_t SlotKi              = 4'd6;
  localparam slot_t SlotKiProduct       = 4'd7;
  localparam slot_t SlotDecide          = 4'd7;
  localparam slot_t SlotStep            = 4'd8;
  localparam slot_t SlotTrim            = 4'd9;
  localparam slot_t SlotLast            = 4'd11;
  localparam int unsigned ResultLatency = int'(SlotDecide) + 1;
  // verilog_format: on

  // verilog_format: off
  localparam int unsigned PowerShift   = 8;
  localparam int unsigned ThermalShift = 4;
  localparam difference_t ErrorMax     = difference_t'(2 ** (ErrorW - 1) - 1);
  localparam difference_t ErrorMin     = difference_t'(-(2 ** (ErrorW - 1)));
  localparam throttle_t LevelMax       = '1;
  // verilog_format: on

  function automatic logic in_window(slot_t slot, slot_t first);
    return (slot >= first) && (slot < first + slot_t'(NumLoops));
  endfunction

  function automatic loop_t window_loop(slot_t slot, slot_t first);
    return loop_t'(slot - first);
  endfunction

  function automatic difference_t widen(power_t value);
    return difference_t'({2'b00, value});
  endfunction

  function automatic error_t saturate_error(difference_t difference);
    if (difference > ErrorMax) begin
      return error_t'(ErrorMax);
    end
    if (difference < ErrorMin) begin
      return error_t'(ErrorMin);
    end
    return error_t'(difference);
  endfunction

  function automatic product_t scale_product(product_t product, loop_t loop);
    if (loop == loop_t'(LoopThermal)) begin
      return product >>> ThermalShift;
    end
    return product >>> PowerShift;
  endfunction

  // ==========================================================================
  // Run sequence
  // ==========================================================================
  slot_t slot_q;
  logic  busy;

  assign busy = (slot_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (start_i || busy) begin
      slot_q <= (slot_q == SlotLast) ? '0 : slot_q + slot_t'(1);
    end
  end

  // ==========================================================================
  // Errors and minimum feasible budget
  // ==========================================================================
  difference_t                short_setpoint;
  difference_t                long_setpoint;
  difference_t                thermal_degrees;
  difference_t                thermal_setpoint;
  error_t      [NumLoops-1:0] error_d;
  error_t      [NumLoops-1:0] error_q;
  power_t                     min_feasible_q;
  logic                       start_clk;

  assign short_setpoint = widen(limits_i.short_limit) - widen(limits_i.short_margin);
  assign long_setpoint = widen(limits_i.long_limit) - widen(limits_i.long_margin);
  assign thermal_degrees  = difference_t'(limits_i.thermal_limit) -
      difference_t'(limits_i.thermal_margin);
  assign thermal_setpoint = thermal_degrees <<< TempFracW;

  assign error_d[LoopShort] = saturate_error(short_setpoint - widen(short_avg_i));
  assign error_d[LoopLong] = saturate_error(long_setpoint - widen(long_avg_i));
  assign error_d[LoopThermal] = saturate_error(thermal_setpoint - widen(power_t'(max_temp_i)));

  mvp_clock_gate u_start_gate (
      .clk_i    (clk_i),
      .en_i     (start_i),
      .test_en_i(1'b0),
      .clk_o    (start_clk)
  );

  always_ff @(posedge start_clk) begin
    error_q        <= error_d;
    min_feasible_q <= min_feasible_i;
  end

  // ==========================================================================
  // Shared multiplier
  // ==========================================================================
  logic     kp_operand;
  logic     operand_load;
  logic     product_load;
  loop_t    operand_loop;
  pi_gain_t loop_gain;
  gain_t    gain_q;
  error_t   error_operand_q;
  loop_t    operand_loop_q;
  product_t product_q;
  loop_t    product_loop_q;
  logic     operand_clk;
  logic     product_clk;

  assign kp_operand   = in_window(slot_q, SlotKp);
  assign operand_load = kp_operand || in_window(slot_q, SlotKi);
  assign product_load = in_window(slot_q, SlotKpProduct) || in_window(slot_q, SlotKiProduct);
  assign operand_loop = kp_operand ? window_loop(slot_q, SlotKp) : window_loop(slot_q, SlotKi);

  always_comb begin
    unique case (operand_loop)
      loop_t'(LoopShort): loop_gain = limits_i.short_gain;
      loop_t'(LoopLong):  loop_gain = limits_i.long_gain;
      default:            loop_gain = limits_i.thermal_gain;
    endcase
  end

  mvp_clock_gate u_operand_gate (
      .clk_i    (clk_i),
      .en_i     (operand_load),
      .test_en_i(1'b0),
      .clk_o    (operand_clk)
  );

  always_ff @(posedge operand_clk) begin
    gain_q          <= kp_operand ? loop_gain.kp : loop_gain.ki;
    error_operand_q <= error_q[operand_loop];
    operand_loop_q  <= operand_loop;
  end

  // The gain is unsigned and gets a zero sign bit. A 16-bit magnitude times a
  // 16-bit signed error always fits 32 bits, so the top bit repeats bit 31.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [GainW+ErrorW:0] product_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign product_full = $signed({1'b0, gain_q}) * error_operand_q;

  // Feed-forward plus trim, added beside the multiply
  trim_t   [NumLoops-1:0] trim_q;
  power_t                 feed_forward;
  output_t                base_d;
  output_t                base_q;

  always_comb begin
    unique case (operand_loop_q)
      loop_t'(LoopShort): feed_forward = limits_i.short_limit;
      loop_t'(LoopLong):  feed_forward = limits_i.long_limit;
      default:            feed_forward = limits_i.budget_max;
    endcase
  end

  assign base_d = output_t'(widen(feed_forward)) + output_t'(trim_q[operand_loop_q] >>> TrimFracW);

  mvp_clock_gate u_product_gate (
      .clk_i    (clk_i),
      .en_i     (product_load),
      .test_en_i(1'b0),
      .clk_o    (product_clk)
  );

  always_ff @(posedge product_clk) begin
    product_q      <= product_t'(product_full);
    product_loop_q <= operand_loop_q;
    base_q         <= base_d;
  end

  // ==========================================================================
  // Loop outputs
  // ==========================================================================
  output_t [NumLoops-1:0] output_q;
  output_t                output_d;

  assign output_d = base_q + output_t'(scale_product(product_q, product_loop_q));

  for (genvar loop = 0; loop < NumLoops; loop++) begin : g_output
    output_t value_q;
    logic    output_clk;

    mvp_clock_gate u_output_gate (
        .clk_i    (clk_i),
        .en_i     (slot_q == SlotOutput + slot_t'(loop)),
        .test_en_i(1'b0),
        .clk_o    (output_clk)
    );

    always_ff @(posedge output_clk) begin
      value_q <= output_d;
    end

    assign output_q[loop] = value_q;
  end

  // ==========================================================================
  // Smallest output
  // ==========================================================================
  output_t lowest_d;
  loop_t   lowest_loop_d;
  output_t lowest_q;
  loop_t   lowest_loop_q;
  logic    lowest_clk;

  // Ties go to the first loop in the order short, long, thermal
  always_comb begin
    lowest_d      = output_q[LoopShort];
    lowest_loop_d = loop_t'(LoopShort);
    if (output_q[LoopLong] < lowest_d) begin
      lowest_d      = output_q[LoopLong];
      lowest_loop_d = loop_t'(LoopLong);
    end
    if (output_q[LoopThermal] < lowest_d) begin
      lowest_d      = output_q[LoopThermal];
      lowest_loop_d = loop_t'(LoopThermal);
    end
  end

  mvp_clock_gate u_lowest_gate (
      .clk_i    (clk_i),
      .en_i     (slot_q == SlotMin),
      .test_en_i(1'b0),
      .clk_o    (lowest_clk)
  );

  always_ff @(posedge lowest_clk) begin
    lowest_q      <= lowest_d;
    lowest_loop_q <= lowest_loop_d;
  end

  // ==========================================================================
  // Budget, limiting loop and cap throttle
  // ==========================================================================
  logic            decide;
  output_t         budget_max;
  output_t         min_feasible;
  logic            above_max;
  output_t         capped;
  power_t          budget_d;
  power_t          budget_q;
  logic            at_minimum;
  logic            short_over;
  throttle_t       level_d;
  throttle_t       level_q;
  logic            rise_d;
  logic            rise_q;
  logic            valid_q;
  logic      [1:0] limiting_q;
  logic            budget_clk;

  assign decide       = (slot_q == SlotDecide);
  assign budget_max   = output_t'(widen(limits_i.budget_max));
  assign min_feasible = output_t'(widen(min_feasible_q));
  assign above_max    = (lowest_q > budget_max);
  assign capped       = above_max ? budget_max : lowest_q;
  assign budget_d     = (capped < min_feasible) ? min_feasible_q : power_t'(capped);
  assign at_minimum   = (budget_d == min_feasible_q);
  assign short_over   = (short_avg_i > limits_i.short_limit);

  always_comb begin
    level_d = level_q;
    rise_d  = 1'b0;
    if (at_minimum) begin
      if (short_over && (level_q != LevelMax)) begin
        level_d = level_q + throttle_t'(1);
        rise_d  = 1'b1;
      end
    end else if (level_q != '0) begin
      level_d = level_q - throttle_t'(1);
    end
  end

  // Reset opens the gates of the flops that reset, so that a reset held low
  // from time zero, which has no falling edge, still clears them in simulation
  mvp_clock_gate u_budget_gate (
      .clk_i    (clk_i),
      .en_i     (decide || !rst_ni),
      .test_en_i(1'b0),
      .clk_o    (budget_clk)
  );

  always_ff @(posedge budget_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q <= '0;
    end else begin
      budget_q <= budget_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limiting_q <= '0;
      level_q    <= '0;
    end else if (decide) begin
      limiting_q <= above_max ? 2'd0 : lowest_loop_q + 2'd1;
      level_q    <= level_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      rise_q  <= 1'b0;
    end else begin
      valid_q <= decide;
      rise_q  <= decide && rise_d;
    end
  end

  assign budget_o        = budget_q;
  assign budget_valid_o  = valid_q;
  assign limiting_loop_o = limiting_q;
  assign cap_level_o     = level_q;
  assign cap_rise_o      = rise_q;

  // ==========================================================================
  // Trim step with back-calculation
  // ==========================================================================
  // The step is cut by the amount the loop output missed the budget, and the
  // cut can shorten the step but never reverse it
  step_t   step_full;
  output_t step_output;
  output_t budget_signed;
  logic    output_below;
  logic    output_above;
  logic    step_in_range;
  cut_t    cut;
  step_t   step_d;
  step_t   step_q;
  logic    step_clk;

  assign step_full = step_t'(scale_product(product_q, product_loop_q));
  assign step_output = output_q[product_loop_q];
  assign budget_signed = output_t'(widen(budget_q));
  assign output_below = (step_output < budget_signed);
  assign output_above = (step_output > budget_signed);

  // Comparing the cut with the step only needs the sign of the miss, so the
  // clamp does not wait for a second carry chain
  assign cut = cut_t'(step_full) - (cut_t'(step_output) <<< TrimFracW) +
      (cut_t'(budget_signed) <<< TrimFracW);

  always_comb begin
    step_d = cut[StepW-1:0];
    if (step_full >= 0) begin
      if (cut < 0) begin
        step_d = '0;
      end else if (output_below) begin
        step_d = step_full;
      end
    end else begin
      if (cut > 0) begin
        step_d = '0;
      end else if (output_above) begin
        step_d = step_full;
      end
    end
  end

  assign step_in_range = (step_full >= 0) ? (step_d >= 0 && step_d <= step_full) :
      (step_d <= 0 && step_d >= step_full);

  mvp_clock_gate u_step_gate (
      .clk_i    (clk_i),
      .en_i     (in_window(slot_q, SlotStep)),
      .test_en_i(1'b0),
      .clk_o    (step_clk)
  );

  always_ff @(posedge step_clk) begin
    step_q <= step_d;
  end

  // ==========================================================================
  // Trims
  // ==========================================================================
  trim_sum_t trim_max;

  assign trim_max = trim_sum_t'({2'b00, limits_i.budget_max, TrimFracW'(0)});

  // Each trim has its own adder, so no select sits in front of the carry chain
  for (genvar loop = 0; loop < NumLoops; loop++) begin : g_trim
    trim_sum_t sum;
    trim_t     trim_d;
    trim_t     value_q;
    logic      trim_clk;

    assign sum = trim_sum_t'(value_q) + trim_sum_t'(step_q);

    always_comb begin
      trim_d = trim_t'(sum);
      if (sum > trim_max) begin
        trim_d = trim_t'(trim_max);
      end else if (sum < -trim_max) begin
        trim_d = trim_t'(-trim_max);
      end
    end

    mvp_clock_gate u_trim_gate (
        .clk_i    (clk_i),
        .en_i     ((slot_q == SlotTrim + slot_t'(loop)) || !rst_ni),
        .test_en_i(1'b0),
        .clk_o    (trim_clk)
    );

    always_ff @(posedge trim_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        value_q <= '0;
      end else begin
        value_q <= trim_d;
      end
    end

    assign trim_q[loop] = value_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `MVP_ASSERT(a_start_idle, start_i |-> !busy, clk_i, rst_ni)
  `MVP_ASSERT(a_held_stable, busy |-> $stable({short_avg_i, long_avg_i, max_temp_i}), clk_i, rst_ni)
  `MVP_ASSERT(a_limits_stable, busy |-> $stable(limits_i), clk_i, rst_ni)
  `MVP_ASSERT(a_valid_pulse, budget_valid_o |=> !budget_valid_o, clk_i, rst_ni)
  `MVP_ASSERT(a_valid_latency, start_i |-> ##ResultLatency budget_valid_o, clk_i, rst_ni)
  `MVP_ASSERT(a_budget_floor, budget_valid_o |-> budget_o >= min_feasible_q, clk_i, rst_ni)
  `MVP_ASSERT(a_budget_ceiling,
              budget_valid_o |-> (budget_o <= limits_i.budget_max) || (budget_o == min_feasible_q),
              clk_i, rst_ni)
  `MVP_ASSERT(a_level_hold, !budget_valid_o |-> $stable(cap_level_o), clk_i, rst_ni)
  `MVP_ASSERT(a_level_step, (cap_level_o - $past(cap_level_o)) inside {3'd0, 3'd1, 3'd7}, clk_i,
              rst_ni)
  `MVP_ASSERT(a_level_up, cap_rise_o == (cap_level_o > $past(cap_level_o)), clk_i, rst_ni)
  `MVP_ASSERT(a_step_direction, in_window(slot_q, SlotStep) |-> step_in_range, clk_i, rst_ni)

  // ==========================================================================
  // Cover points
  // ==========================================================================
`ifndef SYNTHESIS
  // Limiting loop
  `MVP_COVER(c_limiting_budget_max, budget_valid_o && (limiting_loop_o == 2'd0), clk_i, rst_ni)
  `MVP_COVER(c_limiting_short, budget_valid_o && (limiting_loop_o == 2'd1), clk_i, rst_ni)
  `MVP_COVER(c_limiting_long, budget_valid_o && (limiting_loop_o == 2'd2), clk_i, rst_ni)
  `MVP_COVER(c_limiting_thermal, budget_valid_o && (limiting_loop_o == 2'd3), clk_i, rst_ni)

  // Trims at both clamps
  `MVP_COVER(c_short_trim_at_top, trim_sum_t'(trim_q[LoopShort]) == trim_max, clk_i, rst_ni)
  `MVP_COVER(c_short_trim_at_bottom, trim_sum_t'(trim_q[LoopShort]) == -trim_max, clk_i, rst_ni)
  `MVP_COVER(c_long_trim_at_top, trim_sum_t'(trim_q[LoopLong]) == trim_max, clk_i, rst_ni)
  `MVP_COVER(c_long_trim_at_bottom, trim_sum_t'(trim_q[LoopLong]) == -trim_max, clk_i, rst_ni)
  `MVP_COVER(c_thermal_trim_at_top, trim_sum_t'(trim_q[LoopThermal]) == trim_max, clk_i, rst_ni)
  `MVP_COVER(c_thermal_trim_at_bottom, trim_sum_t'(trim_q[LoopThermal]) == -trim_max, clk_i, rst_ni)

  `MVP_COVER(c_budget_at_minimum, budget_valid_o && (budget_o == min_feasible_q), clk_i, rst_ni)
  `MVP_COVER(c_cap_rise, cap_rise_o, clk_i, rst_ni)
  `MVP_COVER(c_cap_at_top, budget_valid_o && (cap_level_o == LevelMax), clk_i, rst_ni)
`endif

endmodule
