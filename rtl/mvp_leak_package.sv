// ============================================================================
// mvp_leak_package.sv : package power, package current and completion
// ============================================================================

module mvp_leak_package
  import mvp_pkg::*;
#(
    parameter int unsigned NUM_CORES        = 16,
    parameter bit          CURRENT_LIMIT_EN = 1'b1,
    parameter int unsigned ProductW         = PowerW + EvalResW
) (
    input  logic                       clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       interval_start_i,
    input  cycle_t                     cycle_i,
    input  logic                       dyn_valid_i,
    input  core_power_t                dyn_i,
    input  logic                       leak_valid_i,
    input  power_t                     leak_i,
    input  logic                       est_done_i,
    // Ignored when the current limit is left out of the build
    /* verilator lint_off UNUSEDSIGNAL */
    input  vcode_t                     rail_i,
    input  logic                       recip_valid_i,
    input  logic        [EvalResW-1:0] recip_result_i,
    input  logic                       current_issue_i,
    input  logic                       product_valid_i,
    input  logic        [ProductW-1:0] product_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       recip_load_o,
    output logic        [EvalArgW-1:0] recip_arg_o,
    output logic        [EvalResW-1:0] recip_o,
    output logic                       current_wait_o,
    output logic                       pkg_valid_o,
    output power_t                     pkg_power_o,
    output current_t                   pkg_current_o,
    output cycle_t                     busy_end_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned TotalW = PowerW + CoreIdxW;
  localparam int unsigned AmpsW  = ProductW + 8;
  localparam int unsigned WholeW = AmpsW - EvalArgW;
  localparam int unsigned ExpoW  = 3;
  // verilog_format: on

  // verilog_format: off
  typedef logic [TotalW-1:0]   total_t;
  typedef logic [AmpsW-1:0]    amps_t;
  typedef logic [WholeW-1:0]   whole_t;
  typedef logic [EvalArgW:0]   low_t;
  typedef logic [EvalResW-1:0] result_t;
  typedef logic [ExpoW-1:0]    expo_t;
  // verilog_format: on

  // verilog_format: off
  localparam power_t PowerMax     = '1;
  localparam current_t CurrentMax = '1;
  // verilog_format: on

  function automatic current_t current_scale(whole_t value, expo_t exponent);
    whole_t shifted;
    shifted = value >> exponent;
    return (shifted[WholeW-1:CurrentW] != '0) ? CurrentMax : shifted[CurrentW-1:0];
  endfunction

  function automatic expo_t msb_index(vcode_t code);
    expo_t index;
    index = '0;
    for (int bit_pos = 0; bit_pos < VcodeW; bit_pos++) begin
      if (code[bit_pos]) begin
        index = expo_t'(bit_pos);
      end
    end
    return index;
  endfunction

  // ==========================================================================
  // Package power
  // ==========================================================================
  total_t            dyn_sum_q;
  total_t            leak_sum_q;
  logic   [TotalW:0] pkg_total;
  logic              pkg_start_q;
  power_t            pkg_power_q;
  logic              sums_enable;
  logic              clk_sums;
  logic              clk_pkg;

  assign sums_enable = interval_start_i || dyn_valid_i || leak_valid_i;

  mvp_clock_gate u_gate_sums (
      .clk_i    (clk_i),
      .en_i     (sums_enable),
      .test_en_i(1'b0),
      .clk_o    (clk_sums)
  );

  always_ff @(posedge clk_sums) begin
    if (interval_start_i) begin
      dyn_sum_q  <= '0;
      leak_sum_q <= '0;
    end else begin
      if (dyn_valid_i) begin
        dyn_sum_q <= dyn_sum_q + total_t'(dyn_i.power);
      end
      if (leak_valid_i) begin
        leak_sum_q <= leak_sum_q + total_t'(leak_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkg_start_q <= 1'b0;
    end else begin
      pkg_start_q <= est_done_i;
    end
  end

  assign pkg_total = {1'b0, dyn_sum_q} + {1'b0, leak_sum_q};

  mvp_clock_gate u_gate_pkg (
      .clk_i    (clk_i),
      .en_i     (pkg_start_q),
      .test_en_i(1'b0),
      .clk_o    (clk_pkg)
  );

  always_ff @(posedge clk_pkg or negedge rst_ni) begin
    if (!rst_ni) begin
      pkg_power_q <= '0;
    end else begin
      pkg_power_q <= (pkg_total[TotalW:PowerW] != '0) ? PowerMax : pkg_total[PowerW-1:0];
    end
  end

  assign pkg_power_o = pkg_power_q;

  // ==========================================================================
  // Package current
  // ==========================================================================
  logic pkg_done;

  if (CURRENT_LIMIT_EN) begin : g_current
    logic     recip_wait_q;
    result_t  recip_q;
    logic     current_wait_q;
    amps_t    times_128;
    amps_t    times_64;
    amps_t    times_8;
    amps_t    amps_sum;
    amps_t    amps_carry;
    low_t     amps_low;
    logic     amps_pair_valid_q;
    whole_t   amps_sum_q;
    whole_t   amps_carry_q;
    logic     amps_low_carry_q;
    logic     amps_valid_q;
    whole_t   amps_q;
    current_t current_q;
    expo_t    exponent;
    logic     clk_recip;
    logic     clk_amps_pair;
    logic     clk_amps;
    logic     clk_current;

    // 1/x of the rail code's mantissa, requested in cycle 1
    assign exponent    = msb_index(rail_i);
    assign recip_arg_o = EvalArgW'({rail_i, EvalArgW'(0)} >> exponent);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        recip_wait_q <= 1'b0;
      end else begin
        recip_wait_q <= interval_start_i;
      end
    end

    assign recip_load_o = recip_wait_q;

    mvp_clock_gate u_gate_recip (
        .clk_i    (clk_i),
        .en_i     (recip_valid_i),
        .test_en_i(1'b0),
        .clk_o    (clk_recip)
    );

    always_ff @(posedge clk_recip) begin
      recip_q <= recip_result_i;
    end

    assign recip_o = recip_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        current_wait_q <= 1'b0;
      end else if (pkg_start_q) begin
        current_wait_q <= 1'b1;
      end else if (current_issue_i) begin
        current_wait_q <= 1'b0;
      end
    end

    assign current_wait_o = current_wait_q;

    // P x R x 200 = (P x R) x (128 + 64 + 8), 200 steps of 5 mV per volt.
    // The three copies are reduced to a carry-save pair and only its low 16
    // bits are added here, because the shift by 16 keeps nothing of them but
    // their carry. The upper bits are added in the next stage, away from the
    // multiplier's sum register and its load of the leakage shifter, and the
    // shift by e and saturation follow in the stage after.
    assign times_128 = amps_t'(product_i) << 7;
    assign times_64 = amps_t'(product_i) << 6;
    assign times_8 = amps_t'(product_i) << 3;

    assign amps_sum = times_128 ^ times_64 ^ times_8;
    assign amps_carry = ((times_128 & times_64) | (times_128 & times_8) | (times_64 & times_8)) << 1;
    assign amps_low = low_t'(amps_sum[EvalArgW-1:0]) + low_t'(amps_carry[EvalArgW-1:0]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        amps_pair_valid_q <= 1'b0;
        amps_valid_q      <= 1'b0;
      end else begin
        amps_pair_valid_q <= product_valid_i;
        amps_valid_q      <= amps_pair_valid_q;
      end
    end

    mvp_clock_gate u_gate_amps_pair (
        .clk_i    (clk_i),
        .en_i     (product_valid_i),
        .test_en_i(1'b0),
        .clk_o    (clk_amps_pair)
    );

    always_ff @(posedge clk_amps_pair) begin
      amps_sum_q       <= amps_sum[AmpsW-1:EvalArgW];
      amps_carry_q     <= amps_carry[AmpsW-1:EvalArgW];
      amps_low_carry_q <= amps_low[EvalArgW];
    end

    mvp_clock_gate u_gate_amps (
        .clk_i    (clk_i),
        .en_i     (amps_pair_valid_q),
        .test_en_i(1'b0),
        .clk_o    (clk_amps)
    );

    always_ff @(posedge clk_amps) begin
      amps_q <= amps_sum_q + amps_carry_q + whole_t'(amps_low_carry_q);
    end

    mvp_clock_gate u_gate_current (
        .clk_i    (clk_i),
        .en_i     (amps_valid_q),
        .test_en_i(1'b0),
        .clk_o    (clk_current)
    );

    always_ff @(posedge clk_current or negedge rst_ni) begin
      if (!rst_ni) begin
        current_q <= '0;
      end else if (rail_i == '0) begin
        current_q <= CurrentMax;
      end else begin
        current_q <= current_scale(amps_q, exponent);
      end
    end

    assign pkg_current_o = current_q;
    assign pkg_done      = amps_valid_q;
  end else begin : g_no_current
    assign recip_arg_o    = '0;
    assign recip_load_o   = 1'b0;
    assign recip_o        = '0;
    assign current_wait_o = 1'b0;
    assign pkg_current_o  = '0;
    assign pkg_done       = 1'b0;
  end

  // ==========================================================================
  // Completion
  // ==========================================================================
  logic   pkg_final;
  logic   pkg_valid_q;
  cycle_t busy_end_q;
  logic   clk_busy_end;

  assign pkg_final = CURRENT_LIMIT_EN ? pkg_done : pkg_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkg_valid_q <= 1'b0;
    end else begin
      pkg_valid_q <= pkg_final;
    end
  end

  mvp_clock_gate u_gate_busy_end (
      .clk_i    (clk_i),
      .en_i     (pkg_valid_q),
      .test_en_i(1'b0),
      .clk_o    (clk_busy_end)
  );

  always_ff @(posedge clk_busy_end or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_end_q <= '0;
    end else begin
      busy_end_q <= cycle_i;
    end
  end

  assign pkg_valid_o = pkg_valid_q;
  assign busy_end_o  = busy_end_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `MVP_ASSERT(a_dyn_in_interval, dyn_valid_i |-> !interval_start_i && 32'(dyn_i.core) < NUM_CORES,
              clk_i, rst_ni)
  `MVP_ASSERT(a_pkg_deadline, pkg_valid_o |-> cycle_i <= WindowCycle - cycle_t'(2), clk_i, rst_ni)

`ifndef SYNTHESIS
  // Per-interval bookkeeping, for the schedule checks only
  logic [MaxCores-1:0] dyn_seen_q;
  logic                pkg_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dyn_seen_q <= '0;
      pkg_seen_q <= 1'b0;
    end else if (interval_start_i) begin
      dyn_seen_q <= '0;
      pkg_seen_q <= 1'b0;
    end else begin
      if (dyn_valid_i) begin
        dyn_seen_q[dyn_i.core] <= 1'b1;
      end
      if (pkg_valid_o) begin
        pkg_seen_q <= 1'b1;
      end
    end
  end

  `MVP_ASSERT(a_dyn_once, dyn_valid_i |-> !dyn_seen_q[dyn_i.core], clk_i, rst_ni)
  `MVP_ASSERT(a_pkg_once, pkg_valid_o |-> !pkg_seen_q, clk_i, rst_ni)
  `MVP_ASSERT(a_pkg_before_window,
              cycle_i == WindowCycle - cycle_t'(2) |-> pkg_seen_q || pkg_valid_o, clk_i, rst_ni)
`endif

endmodule
