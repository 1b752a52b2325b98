// ============================================================================
// mvp_leak_package.sv : core and package current, package power
// ============================================================================

module mvp_leak_package
  import mvp_pkg::*;
#(
    parameter int unsigned NUM_CORES        = 16,
    parameter bit          CURRENT_LIMIT_EN = 1'b1,
    parameter bit          CORE_RAIL_EN     = 1'b1,
    parameter int unsigned ProductW         = PowerW + EvalResW,
    parameter int unsigned ExponentW        = 10
) (
    input  logic                        clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        interval_start_i,
    input  cycle_t                      cycle_i,
    input  logic                        dyn_valid_i,
    input  core_power_t                 dyn_i,
    // Parts of these are left unused by some builds
    /* verilator lint_off UNUSEDSIGNAL */
    input  power_t      [NUM_CORES-1:0] leak_power_i,
    input  logic                        terms_done_i,
    input  logic                        leak_valid_i,
    input  power_t                      leak_i,
    input  logic                        est_done_i,
    input  logic                        recip_valid_i,
    input  logic        [ EvalTagW-1:0] recip_tag_i,
    input  logic        [ EvalResW-1:0] recip_result_i,
    input  logic                        current_issue_i,
    input  logic                        power_issue_i,
    input  logic                        product_valid_i,
    input  logic                        power_valid_i,
    input  logic        [ ProductW-1:0] product_i,
    input  logic        [ EvalTagW-1:0] product_core_i,
    input  logic signed [ExponentW-1:0] product_exponent_i,
    input  logic                        product_zero_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        current_wait_o,
    output logic        [ EvalTagW-1:0] current_core_o,
    output power_t                      current_power_o,
    output logic        [ EvalResW-1:0] current_recip_o,
    output logic                        power_wait_o,
    output current_t                    power_current_o,
    output current_t    [NUM_CORES-1:0] core_current_o,
    output logic                        pkg_valid_o,
    output power_t                      pkg_power_o,
    output current_t                    pkg_current_o,
    output cycle_t                      busy_end_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned TotalW   = PowerW + CoreIdxW;
  localparam int unsigned AmpsW    = ProductW + 8;
  localparam int unsigned WholeW   = AmpsW - EvalArgW;
  localparam int unsigned ExpoW    = 3;
  localparam int unsigned VoltsLsb = 15;
  localparam bit          AmpsEn   = CURRENT_LIMIT_EN || CORE_RAIL_EN;
  // verilog_format: on

  // verilog_format: off
  typedef logic [TotalW-1:0]   total_t;
  typedef logic [AmpsW-1:0]    amps_t;
  typedef logic [WholeW-1:0]   whole_t;
  typedef logic [EvalArgW:0]   low_t;
  typedef logic [EvalResW-1:0] result_t;
  typedef logic [ExpoW-1:0]    expo_t;
  typedef logic [EvalTagW-1:0] tag_t;
  typedef logic [CoreIdxW:0]   count_t;
  // verilog_format: on

  // Current on its way through the scaling stages
  typedef struct packed {
    tag_t  core;
    expo_t exponent;
    logic  zero;
  } amps_tag_t;

  // verilog_format: off
  localparam power_t PowerMax     = '1;
  localparam current_t CurrentMax = '1;
  localparam count_t CoreCount    = count_t'(NUM_CORES);
  localparam tag_t LastCore       = tag_t'(NUM_CORES - 1);
  // verilog_format: on

  function automatic current_t current_scale(whole_t value, expo_t exponent);
    whole_t shifted;
    shifted = value >> exponent;
    return (shifted[WholeW-1:CurrentW] != '0) ? CurrentMax : shifted[CurrentW-1:0];
  endfunction

  // ==========================================================================
  // Current scaling by 200
  // ==========================================================================
  // P x R x 200 = (P x R) x (128 + 64 + 8), 200 steps of 5 mV per volt.
  // The three copies are reduced to a carry-save pair and only its low 16
  // bits are added here, because the shift by 16 keeps nothing of them but
  // their carry. The upper bits are added in the next stage, away from the
  // multiplier's sum register and its load of the leakage shifter, and the
  // shift by e and saturation follow in the stage after.
  // Left unused when the build has no current
  /* verilator lint_off UNUSEDSIGNAL */
  logic      amps_valid_q;
  amps_tag_t amps_tag_q;
  whole_t    amps_q;
  current_t  amps_current;
  /* verilator lint_on UNUSEDSIGNAL */

  if (AmpsEn) begin : g_amps
    amps_t     times_128;
    amps_t     times_64;
    amps_t     times_8;
    amps_t     amps_sum;
    amps_t     amps_carry;
    low_t      amps_low;
    logic      amps_pair_valid_q;
    amps_tag_t amps_pair_tag_q;
    whole_t    amps_sum_q;
    whole_t    amps_carry_q;
    logic      amps_low_carry_q;
    logic      clk_amps_pair;
    logic      clk_amps;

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
      amps_sum_q <= amps_sum[AmpsW-1:EvalArgW];
      amps_carry_q <= amps_carry[AmpsW-1:EvalArgW];
      amps_low_carry_q <= amps_low[EvalArgW];
      amps_pair_tag_q <= '{
          core: product_core_i,
          exponent: expo_t'(product_exponent_i),
          zero: product_zero_i
      };
    end

    mvp_clock_gate u_gate_amps (
        .clk_i    (clk_i),
        .en_i     (amps_pair_valid_q),
        .test_en_i(1'b0),
        .clk_o    (clk_amps)
    );

    always_ff @(posedge clk_amps) begin
      amps_q     <= amps_sum_q + amps_carry_q + whole_t'(amps_low_carry_q);
      amps_tag_q <= amps_pair_tag_q;
    end

    assign amps_current = amps_tag_q.zero ? CurrentMax : current_scale(amps_q, amps_tag_q.exponent);
  end else begin : g_no_amps
    assign amps_valid_q = 1'b0;
    assign amps_tag_q   = '0;
    assign amps_q       = '0;
    assign amps_current = '0;
  end

  // ==========================================================================
  // Shared rail: package power and current
  // ==========================================================================
  logic pkg_final;

  if (!CORE_RAIL_EN) begin : g_shared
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

    assign pkg_power_o     = pkg_power_q;
    assign current_core_o  = '0;
    assign current_power_o = pkg_power_q;
    assign power_wait_o    = 1'b0;
    assign power_current_o = '0;
    assign core_current_o  = '0;

    if (CURRENT_LIMIT_EN) begin : g_current
      logic     current_wait_q;
      result_t  recip_q;
      current_t current_q;
      logic     clk_recip;
      logic     clk_current;

      mvp_clock_gate u_gate_recip (
          .clk_i    (clk_i),
          .en_i     (recip_valid_i),
          .test_en_i(1'b0),
          .clk_o    (clk_recip)
      );

      always_ff @(posedge clk_recip) begin
        recip_q <= recip_result_i;
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          current_wait_q <= 1'b0;
        end else if (pkg_start_q) begin
          current_wait_q <= 1'b1;
        end else if (current_issue_i) begin
          current_wait_q <= 1'b0;
        end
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
        end else begin
          current_q <= amps_current;
        end
      end

      assign current_wait_o  = current_wait_q;
      assign current_recip_o = recip_q;
      assign pkg_current_o   = current_q;
      assign pkg_final       = amps_valid_q;
    end else begin : g_no_current
      assign current_wait_o  = 1'b0;
      assign current_recip_o = '0;
      assign pkg_current_o   = '0;
      assign pkg_final       = pkg_start_q;
    end
  end

  // ==========================================================================
  // Per-core rails: core currents, package current and power
  // ==========================================================================
  if (CORE_RAIL_EN) begin : g_rails
    result_t  [NUM_CORES-1:0] recip_q;
    current_t [NUM_CORES-1:0] current_q;
    count_t                   dyn_count_q;
    count_t                   next_core_q;
    tag_t                     next_index;
    logic                     dyn_bypass;
    logic                     dyn_arrived;
    power_t                   next_dyn;
    logic     [     PowerW:0] next_power;
    logic                     out_valid_q;
    tag_t                     out_core_q;
    current_t                 out_q;
    logic     [   TotalW-1:0] sum_q;
    logic                     sum_over;
    logic                     power_wait_q;
    current_t                 pkg_current_q;
    power_t                   pkg_power_q;
    logic                     clk_out;
    logic                     clk_sum;
    logic                     clk_pkg_current;
    logic                     clk_pkg_power;

    // Core results arrive in core order, one per cycle at most, so a core's
    // current slot waits only for its own dynamic power and for the end of
    // the early leakage work. A core that is next in line takes its dynamic
    // power straight from the estimator's output register.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dyn_count_q <= CoreCount;
        next_core_q <= CoreCount;
      end else if (interval_start_i) begin
        dyn_count_q <= '0;
        next_core_q <= '0;
      end else begin
        if (dyn_valid_i) begin
          dyn_count_q <= dyn_count_q + count_t'(1);
        end
        if (current_issue_i) begin
          next_core_q <= next_core_q + count_t'(1);
        end
      end
    end

    assign next_index      = next_core_q[CoreIdxW-1:0];
    assign dyn_bypass      = (next_core_q == dyn_count_q);
    assign dyn_arrived     = (next_core_q < dyn_count_q) || (dyn_bypass && dyn_valid_i);
    assign next_dyn        = dyn_bypass ? dyn_i.power : current_q[next_index];
    assign next_power      = {1'b0, next_dyn} + {1'b0, leak_power_i[next_index]};

    assign current_wait_o  = terms_done_i && (next_core_q < CoreCount) && dyn_arrived;
    assign current_core_o  = next_index;
    assign current_power_o = next_power[PowerW] ? PowerMax : next_power[PowerW-1:0];
    assign current_recip_o = recip_q[next_index];

    // Reciprocals of the core codes
    for (genvar core = 0; core < NUM_CORES; core++) begin : g_recip
      logic    write;
      logic    clk_core;
      result_t recip_core_q;

      assign write = recip_valid_i && (recip_tag_i == tag_t'(core));

      mvp_clock_gate u_gate_core (
          .clk_i    (clk_i),
          .en_i     (write),
          .test_en_i(1'b0),
          .clk_o    (clk_core)
      );

      always_ff @(posedge clk_core) begin
        recip_core_q <= recip_result_i;
      end

      assign recip_q[core] = recip_core_q;
    end

    // Scaled core current
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q <= 1'b0;
      end else begin
        out_valid_q <= amps_valid_q;
      end
    end

    mvp_clock_gate u_gate_out (
        .clk_i    (clk_i),
        .en_i     (amps_valid_q),
        .test_en_i(1'b0),
        .clk_o    (clk_out)
    );

    always_ff @(posedge clk_out) begin
      out_q      <= amps_current;
      out_core_q <= amps_tag_q.core;
    end

    // Core current registers. Each one holds the core's dynamic power from
    // its arrival until its current replaces it, which saves a second bank
    // of registers. The held set copies them in cycle 0, when every one
    // holds a current.
    for (genvar core = 0; core < NUM_CORES; core++) begin : g_current
      logic     dyn_write;
      logic     out_write;
      logic     clk_core;
      current_t current_core_q;

      assign dyn_write = dyn_valid_i && (dyn_i.core == tag_t'(core));
      assign out_write = out_valid_q && (out_core_q == tag_t'(core));

      mvp_clock_gate u_gate_core (
          .clk_i    (clk_i),
          .en_i     (dyn_write || out_write),
          .test_en_i(1'b0),
          .clk_o    (clk_core)
      );

      always_ff @(posedge clk_core or negedge rst_ni) begin
        if (!rst_ni) begin
          current_core_q <= '0;
        end else if (out_write) begin
          current_core_q <= out_q;
        end else begin
          current_core_q <= dyn_i.power;
        end
      end

      assign current_q[core] = current_core_q;

      `MVP_ASSERT(a_write_one_source, !(dyn_write && out_write), clk_i, rst_ni)
    end

    assign core_current_o = current_q;

    // Package current, the exact sum of the core currents
    mvp_clock_gate u_gate_sum (
        .clk_i    (clk_i),
        .en_i     (interval_start_i || out_valid_q),
        .test_en_i(1'b0),
        .clk_o    (clk_sum)
    );

    always_ff @(posedge clk_sum) begin
      if (interval_start_i) begin
        sum_q <= '0;
      end else begin
        sum_q <= sum_q + TotalW'(out_q);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        power_wait_q <= 1'b0;
      end else if (out_valid_q && (out_core_q == LastCore)) begin
        power_wait_q <= 1'b1;
      end else if (power_issue_i) begin
        power_wait_q <= 1'b0;
      end
    end

    assign sum_over        = (sum_q[TotalW-1:CurrentW] != '0);
    assign power_wait_o    = power_wait_q;
    assign power_current_o = sum_over ? CurrentMax : sum_q[CurrentW-1:0];

    mvp_clock_gate u_gate_pkg_current (
        .clk_i    (clk_i),
        .en_i     (power_issue_i),
        .test_en_i(1'b0),
        .clk_o    (clk_pkg_current)
    );

    always_ff @(posedge clk_pkg_current or negedge rst_ni) begin
      if (!rst_ni) begin
        pkg_current_q <= '0;
      end else begin
        pkg_current_q <= power_current_o;
      end
    end

    // Package power, the rail voltage times the package current
    mvp_clock_gate u_gate_pkg_power (
        .clk_i    (clk_i),
        .en_i     (power_valid_i),
        .test_en_i(1'b0),
        .clk_o    (clk_pkg_power)
    );

    always_ff @(posedge clk_pkg_power or negedge rst_ni) begin
      if (!rst_ni) begin
        pkg_power_q <= '0;
      end else if (product_i[ProductW-1:VoltsLsb+PowerW] != '0) begin
        pkg_power_q <= PowerMax;
      end else begin
        pkg_power_q <= product_i[VoltsLsb+:PowerW];
      end
    end

    assign pkg_power_o   = pkg_power_q;
    assign pkg_current_o = pkg_current_q;
    assign pkg_final     = power_valid_i;

    `MVP_ASSERT(a_dyn_in_order, dyn_valid_i |-> count_t'(dyn_i.core) == dyn_count_q, clk_i, rst_ni)
    `MVP_ASSERT(a_current_after_terms, current_issue_i |-> terms_done_i && dyn_arrived, clk_i,
                rst_ni)
    `MVP_ASSERT(a_currents_final,
                interval_start_i |-> !power_wait_q && !out_valid_q && !amps_valid_q, clk_i, rst_ni)
    `MVP_ASSERT(a_power_once, power_issue_i |=> !power_wait_q, clk_i, rst_ni)
  end

  // ==========================================================================
  // Completion
  // ==========================================================================
  logic   pkg_valid_q;
  cycle_t busy_end_q;
  logic   clk_busy_end;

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
