// ============================================================================
// mvp_power_est.sv : dynamic power estimator on one shared multiplier
// ============================================================================

module mvp_power_est
  import mvp_pkg::*;
#(
    parameter int unsigned NUM_CORES    = 16,
    parameter bit          CORE_RAIL_EN = 1'b1
) (
    input  logic                        clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        interval_start_i,
    input  vcode_t                      rail_code_i,
    input  vcode_t      [NUM_CORES-1:0] core_vcode_i,
    input  ratio_t      [NUM_CORES-1:0] ratio_i,
    input  weights_t                    weights_i,
    input  logic        [         15:0] power_scale_i,
    input  logic                        beat_valid_i,
    input  snap_beat_t                  beat_i,
    input  logic                        drain_done_i,
    input  logic        [NUM_CORES-1:0] stale_i,
    output logic                        dyn_valid_o,
    output core_power_t                 dyn_o,
    output logic                        done_o,
    output core_est_t   [NUM_CORES-1:0] est_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Widths and types
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned OperandAW  = 16;
  localparam int unsigned OperandBW  = 12;
  localparam int unsigned HalfBW     = OperandBW / 2;
  localparam int unsigned PartialW   = OperandAW + HalfBW;
  localparam int unsigned ProductW   = OperandAW + OperandBW;
  localparam int unsigned ScaleW     = 16;
  localparam int unsigned FactorW    = 12;
  localparam int unsigned NormW      = 16;
  localparam int unsigned ShiftW     = 5;
  localparam int unsigned MaxShift   = ActSumW - NormW;
  localparam int unsigned ScaleFracW = 8;
  localparam int unsigned RatioFracW = 6;
  localparam int unsigned RailFracW  = 4;
  localparam int unsigned StoreW     = CORE_RAIL_EN ? ScaleW : FactorW;
  // verilog_format: on

  // verilog_format: off
  typedef logic [OperandAW-1:0] operand_a_t;
  typedef logic [OperandBW-1:0] operand_b_t;
  typedef logic [PartialW-1:0]  partial_t;
  typedef logic [ProductW-1:0]  product_t;
  typedef logic [ScaleW-1:0]    scale_t;
  typedef logic [FactorW-1:0]   factor_t;
  typedef logic [StoreW-1:0]    store_t;
  typedef logic [NormW-1:0]     norm_t;
  typedef logic [ShiftW-1:0]    shift_t;
  typedef logic [CoreIdxW-1:0]  core_idx_t;
  // verilog_format: on

  // verilog_format: off
  localparam core_idx_t LastCore             = core_idx_t'(NUM_CORES - 1);
  localparam logic [EventIdxW-1:0] LastEvent = EventIdxW'(NumEvents - 1);
  localparam scale_t ScaleMax                = '1;
  localparam factor_t FactorMax              = '1;
  localparam power_t PowerMax                = '1;
  // verilog_format: on

  typedef enum logic [2:0] {
    SlotBeat   = 3'd0,
    SlotRail   = 3'd1,
    SlotScale  = 3'd2,
    SlotFactor = 3'd3,
    SlotPower  = 3'd4,
    SlotSquare = 3'd5,
    SlotQs     = 3'd6
  } slot_e;

  // Per-core factor passes with per-core rails
  typedef enum logic [1:0] {
    PassSquare = 2'd0,
    PassScale  = 2'd1,
    PassRatio  = 2'd2
  } pass_e;

  typedef enum logic [1:0] {
    SeqIdle   = 2'd0,
    SeqFactor = 2'd1,
    SeqPower  = 2'd2
  } seq_e;

  // Travels with each product through the multiplier
  typedef struct packed {
    slot_e     slot;
    core_idx_t core;
    logic      first;
    logic      last;
    shift_t    shift;
  } tag_t;

  typedef struct packed {
    event_count_t count;
    weight_t      weight;
    core_idx_t    core;
    logic         first;
    logic         last;
  } beat_reg_t;

  typedef struct packed {
    norm_t     sum;
    factor_t   factor;
    shift_t    shift;
    core_idx_t core;
  } norm_reg_t;

  // Bit length of the sum above the normalized width
  function automatic shift_t norm_shift(act_sum_t sum);
    shift_t shift;
    shift = '0;
    for (int b = NormW; b < ActSumW; b++) begin
      if (sum[b]) begin
        shift = shift_t'(b - NormW + 1);
      end
    end
    return shift;
  endfunction

  // ==========================================================================
  // Sampled in cycle 0
  // ==========================================================================
  ratio_t [NUM_CORES-1:0] ratio_q;
  logic                   ratio_clk;

  mvp_clock_gate u_ratio_gate (
      .clk_i    (clk_i),
      .en_i     (interval_start_i),
      .test_en_i(1'b0),
      .clk_o    (ratio_clk)
  );

  always_ff @(posedge ratio_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_q <= '0;
    end else begin
      ratio_q <= ratio_i;
    end
  end

  // scale_q holds POWER_SCALE from cycle 0 until the QS product replaces it,
  // which saves a second 16-bit register for the factor slots
  product_t product_q;
  tag_t     product_tag_q;
  logic     product_valid_q;
  logic     scale_write;
  scale_t   scale_d;
  scale_t   scale_q;
  logic     scale_en;
  logic     scale_clk;

  assign scale_write = product_valid_q && (product_tag_q.slot == SlotScale);
  assign scale_en    = interval_start_i || scale_write;

  always_comb begin
    if (interval_start_i) begin
      scale_d = power_scale_i;
    end else if (|product_q[ProductW-1:ScaleFracW+ScaleW]) begin
      scale_d = ScaleMax;
    end else begin
      scale_d = product_q[ScaleFracW+:ScaleW];
    end
  end

  mvp_clock_gate u_scale_gate (
      .clk_i    (clk_i),
      .en_i     (scale_en),
      .test_en_i(1'b0),
      .clk_o    (scale_clk)
  );

  always_ff @(posedge scale_clk) begin
    scale_q <= scale_d;
  end

  // ==========================================================================
  // Beat input
  // ==========================================================================
  logic      beat_valid_q;
  beat_reg_t beat_q;
  logic      beat_clk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_valid_i;
    end
  end

  mvp_clock_gate u_beat_gate (
      .clk_i    (clk_i),
      .en_i     (beat_valid_i),
      .test_en_i(1'b0),
      .clk_o    (beat_clk)
  );

  always_ff @(posedge beat_clk) begin
    beat_q <= '{
        count: beat_i.count,
        weight: weights_i[beat_i.event_idx],
        core: beat_i.core,
        first: (beat_i.event_idx == '0),
        last: beat_i.last
    };
  end

  // ==========================================================================
  // Slot sequencer
  // ==========================================================================
  // The factor slots follow the QS product. The power slots start when the
  // last beat is in the accumulate stage, so the first activity sum is read
  // in the cycle after the last one is written.
  seq_e      seq_q;
  core_idx_t seq_core_q;
  logic      tail_pending_q;
  logic      beats_ahead;
  logic      factor_start;
  logic      power_start;
  logic      seq_last;
  logic      multiply_valid_q;
  tag_t      multiply_tag_q;
  logic      factors_ready;

  assign beats_ahead = beat_valid_q || (multiply_valid_q && (multiply_tag_q.slot == SlotBeat));
  assign factor_start = scale_write;
  assign power_start = (drain_done_i || tail_pending_q) && !beats_ahead
                    && (seq_q == SeqIdle) && !factor_start && factors_ready;
  assign seq_last = (seq_core_q == LastCore);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q      <= SeqIdle;
      seq_core_q <= '0;
    end else if (seq_q != SeqIdle) begin
      seq_core_q <= seq_core_q + core_idx_t'(1);
      if (seq_last) begin
        seq_q      <= SeqIdle;
        seq_core_q <= '0;
      end
    end else if (factor_start) begin
      seq_q <= SeqFactor;
    end else if (power_start) begin
      seq_q <= SeqPower;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_pending_q <= 1'b0;
    end else if (drain_done_i && !power_start) begin
      tail_pending_q <= 1'b1;
    end else if (power_start) begin
      tail_pending_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Per-core factor passes
  // ==========================================================================
  // With per-core rails each core's factor takes three dependent slots, one
  // pass over the cores each, in any cycle that no beat takes. A pass reads
  // and rewrites the core's factor register, which holds the core code from
  // cycle 0, then V squared over 16, then QS and finally the factor.
  logic      pass_run_q;
  pass_e     pass_q;
  core_idx_t pass_core_q;
  logic      pass_hazard;
  logic      issue_pass;
  logic      factors_done_q;
  logic      product_pass;
  logic      multiply_pass;

  assign multiply_pass = multiply_tag_q.slot inside {SlotSquare, SlotQs, SlotFactor};
  assign product_pass = product_tag_q.slot inside {SlotSquare, SlotQs, SlotFactor};

  // Only below three cores can a slot's own previous pass still be in flight
  assign pass_hazard = (multiply_valid_q && multiply_pass && (multiply_tag_q.core == pass_core_q))
                    || (product_valid_q && product_pass && (product_tag_q.core == pass_core_q));
  assign issue_pass = CORE_RAIL_EN && pass_run_q && !beat_valid_q && !pass_hazard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_run_q  <= 1'b0;
      pass_q      <= PassSquare;
      pass_core_q <= '0;
    end else if (interval_start_i) begin
      pass_run_q  <= CORE_RAIL_EN;
      pass_q      <= PassSquare;
      pass_core_q <= '0;
    end else if (issue_pass) begin
      pass_core_q <= pass_core_q + core_idx_t'(1);
      if (pass_core_q == LastCore) begin
        pass_core_q <= '0;
        if (pass_q == PassRatio) begin
          pass_run_q <= 1'b0;
        end else begin
          pass_q <= pass_e'(pass_q + 2'd1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      factors_done_q <= 1'b0;
    end else if (interval_start_i) begin
      factors_done_q <= 1'b0;
    end else if (product_valid_q && (product_tag_q.slot == SlotFactor)
                 && (product_tag_q.core == LastCore)) begin
      factors_done_q <= 1'b1;
    end
  end

  assign factors_ready = !CORE_RAIL_EN || factors_done_q;

  // ==========================================================================
  // Normalization
  // ==========================================================================
  act_sum_t  [NUM_CORES-1:0] act_sum;
  store_t    [NUM_CORES-1:0] factor;
  logic                      norm_valid_q;
  norm_reg_t                 norm_q;
  logic                      norm_en;
  logic                      norm_clk;
  act_sum_t                  norm_input;
  shift_t                    norm_amount;
  logic                      sum_write_q;
  core_idx_t                 sum_core_q;
  act_sum_t                  sum_q;

  // The first power slot can come while the last activity sum is still on
  // its way to the per-core registers, so that core is read from sum_q.
  assign norm_en     = (seq_q == SeqPower);
  assign norm_input  = (sum_write_q && (sum_core_q == seq_core_q)) ? sum_q : act_sum[seq_core_q];
  assign norm_amount = norm_shift(norm_input);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_valid_q <= 1'b0;
    end else begin
      norm_valid_q <= norm_en;
    end
  end

  mvp_clock_gate u_norm_gate (
      .clk_i    (clk_i),
      .en_i     (norm_en),
      .test_en_i(1'b0),
      .clk_o    (norm_clk)
  );

  always_ff @(posedge norm_clk) begin
    norm_q <= '{
        sum: norm_t'(norm_input >> norm_amount),
        factor: factor_t'(factor[seq_core_q]),
        shift: norm_amount,
        core: seq_core_q
    };
  end

  // ==========================================================================
  // Multiplier operands
  // ==========================================================================
  // Slot order in an interval: V squared in cycle 0, QS when V squared leaves
  // the multiplier, one factor per core after QS, then beats from cycle 21
  // and one power slot per core after the drain. With per-core rails the
  // three factor passes replace the first three and yield to beats.
  logic             issue_beat;
  logic             issue_rail;
  logic             issue_scale;
  logic             issue_factor;
  logic             issue_power;
  logic             issue;
  logic       [5:0] issue_onehot;
  operand_a_t       operand_a;
  operand_b_t       operand_b;
  tag_t             issue_tag;

  assign issue_beat = beat_valid_q;
  assign issue_rail = !CORE_RAIL_EN && interval_start_i;
  assign issue_scale = product_valid_q && (product_tag_q.slot == SlotRail);
  assign issue_factor = (seq_q == SeqFactor);
  assign issue_power = norm_valid_q;
  assign issue_onehot = {
    issue_beat, issue_rail, issue_scale, issue_factor, issue_pass, issue_power
  };
  assign issue = |issue_onehot;

  always_comb begin
    operand_a = '0;
    operand_b = '0;
    issue_tag = '{slot: SlotBeat, core: '0, first: 1'b0, last: 1'b0, shift: '0};
    if (issue_beat) begin
      operand_a       = beat_q.count;
      operand_b       = beat_q.weight;
      issue_tag.core  = beat_q.core;
      issue_tag.first = beat_q.first;
      issue_tag.last  = beat_q.last;
    end else if (issue_rail) begin
      operand_a      = operand_a_t'(rail_code_i);
      operand_b      = operand_b_t'(rail_code_i);
      issue_tag.slot = SlotRail;
    end else if (issue_scale) begin
      operand_a      = scale_q;
      operand_b      = product_q[RailFracW+:OperandBW];
      issue_tag.slot = SlotScale;
    end else if (issue_factor) begin
      operand_a      = scale_q;
      operand_b      = operand_b_t'(ratio_q[seq_core_q]);
      issue_tag.slot = SlotFactor;
      issue_tag.core = seq_core_q;
    end else if (issue_pass) begin
      issue_tag.core = pass_core_q;
      unique case (pass_q)
        PassSquare: begin
          operand_a      = operand_a_t'(factor[pass_core_q][VcodeW-1:0]);
          operand_b      = operand_b_t'(factor[pass_core_q][VcodeW-1:0]);
          issue_tag.slot = SlotSquare;
        end
        PassScale: begin
          operand_a      = scale_q;
          operand_b      = factor[pass_core_q][OperandBW-1:0];
          issue_tag.slot = SlotQs;
        end
        default: begin
          operand_a      = operand_a_t'(factor[pass_core_q]);
          operand_b      = operand_b_t'(ratio_q[pass_core_q]);
          issue_tag.slot = SlotFactor;
        end
      endcase
    end else if (issue_power) begin
      operand_a       = norm_q.sum;
      operand_b       = norm_q.factor;
      issue_tag.slot  = SlotPower;
      issue_tag.core  = norm_q.core;
      issue_tag.shift = norm_q.shift;
    end
  end

  // ==========================================================================
  // Multiplier stage 1: two 16x6 halves
  // ==========================================================================
  partial_t low_q;
  partial_t high_q;
  logic     multiply_clk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      multiply_valid_q <= 1'b0;
    end else begin
      multiply_valid_q <= issue;
    end
  end

  mvp_clock_gate u_multiply_gate (
      .clk_i    (clk_i),
      .en_i     (issue),
      .test_en_i(1'b0),
      .clk_o    (multiply_clk)
  );

  always_ff @(posedge multiply_clk) begin
    low_q          <= partial_t'(operand_a) * partial_t'(operand_b[HalfBW-1:0]);
    high_q         <= partial_t'(operand_a) * partial_t'(operand_b[OperandBW-1:HalfBW]);
    multiply_tag_q <= issue_tag;
  end

  // ==========================================================================
  // Multiplier stage 2: halves added
  // ==========================================================================
  logic product_clk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= multiply_valid_q;
    end
  end

  mvp_clock_gate u_product_gate (
      .clk_i    (clk_i),
      .en_i     (multiply_valid_q),
      .test_en_i(1'b0),
      .clk_o    (product_clk)
  );

  always_ff @(posedge product_clk) begin
    product_q     <= product_t'(low_q) + (product_t'(high_q) << HalfBW);
    product_tag_q <= multiply_tag_q;
  end

  // ==========================================================================
  // Core factors
  // ==========================================================================
  logic   factor_write;
  store_t factor_d;

  assign factor_write = product_valid_q && product_pass;

  always_comb begin
    if (product_tag_q.slot == SlotSquare) begin
      factor_d = store_t'(product_q[RailFracW+:OperandBW]);
    end else if (product_tag_q.slot == SlotQs) begin
      factor_d = store_t'(scale_d);
    end else if (|product_q[ProductW-1:RatioFracW+FactorW]) begin
      factor_d = store_t'(FactorMax);
    end else begin
      factor_d = store_t'(product_q[RatioFracW+:FactorW]);
    end
  end

  // ==========================================================================
  // Accumulate and activity sums
  // ==========================================================================
  // A first beat restarts the sum, which drops the partial sum of a core
  // whose snapshot was abandoned. Only a beat marked last commits a sum.
  // The sum goes to the per-core registers one cycle later from its own
  // register, which keeps their load off both the adder and acc_q.
  logic     accumulate;
  logic     commit;
  act_sum_t sum;
  act_sum_t acc_q;
  logic     acc_clk;
  logic     commit_clk;

  assign accumulate = product_valid_q && (product_tag_q.slot == SlotBeat);
  assign commit     = accumulate && product_tag_q.last;
  assign sum        = (product_tag_q.first ? '0 : acc_q) + act_sum_t'(product_q);

  mvp_clock_gate u_acc_gate (
      .clk_i    (clk_i),
      .en_i     (accumulate),
      .test_en_i(1'b0),
      .clk_o    (acc_clk)
  );

  always_ff @(posedge acc_clk) begin
    acc_q <= sum;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_write_q <= 1'b0;
    end else begin
      sum_write_q <= commit;
    end
  end

  mvp_clock_gate u_commit_gate (
      .clk_i    (clk_i),
      .en_i     (commit),
      .test_en_i(1'b0),
      .clk_o    (commit_clk)
  );

  always_ff @(posedge commit_clk) begin
    sum_q      <= sum;
    sum_core_q <= product_tag_q.core;
  end

  // ==========================================================================
  // Power shift and saturation
  // ==========================================================================
  // (product << k) >> 16 is formed as (2 x product) >> (17 - k), one right
  // shifter that drops no bit for any k up to 17
  logic                power_write;
  logic   [ProductW:0] power_full;
  power_t              power;

  assign power_write = product_valid_q && (product_tag_q.slot == SlotPower);
  assign power_full  = {product_q, 1'b0} >> (shift_t'(MaxShift) - product_tag_q.shift);
  assign power       = (|power_full[ProductW:PowerW]) ? PowerMax : power_full[PowerW-1:0];

  // ==========================================================================
  // Per-core registers
  // ==========================================================================
  power_t [NUM_CORES-1:0] dyn_power;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    act_sum_t act_sum_q;
    store_t   factor_q;
    power_t   dyn_power_q;
    logic     sum_en;
    logic     sum_clk;
    logic     factor_en;
    logic     factor_clk;
    logic     power_en;
    logic     power_clk;

    assign sum_en = sum_write_q && (sum_core_q == core_idx_t'(core));
    assign factor_en = (factor_write && (product_tag_q.core == core_idx_t'(core)))
                    || (CORE_RAIL_EN && interval_start_i);
    assign power_en = power_write && (product_tag_q.core == core_idx_t'(core));

    mvp_clock_gate u_sum_gate (
        .clk_i    (clk_i),
        .en_i     (sum_en),
        .test_en_i(1'b0),
        .clk_o    (sum_clk)
    );

    mvp_clock_gate u_factor_gate (
        .clk_i    (clk_i),
        .en_i     (factor_en),
        .test_en_i(1'b0),
        .clk_o    (factor_clk)
    );

    mvp_clock_gate u_power_gate (
        .clk_i    (clk_i),
        .en_i     (power_en),
        .test_en_i(1'b0),
        .clk_o    (power_clk)
    );

    always_ff @(posedge sum_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        act_sum_q <= '0;
      end else begin
        act_sum_q <= sum_q;
      end
    end

    always_ff @(posedge factor_clk) begin
      factor_q <= (CORE_RAIL_EN && interval_start_i) ? store_t'(core_vcode_i[core]) : factor_d;
    end

    always_ff @(posedge power_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        dyn_power_q <= '0;
      end else begin
        dyn_power_q <= power;
      end
    end

    assign act_sum[core]   = act_sum_q;
    assign factor[core]    = factor_q;
    assign dyn_power[core] = dyn_power_q;
  end

  // ==========================================================================
  // Stale flags
  // ==========================================================================
  logic [NUM_CORES-1:0] stale_q;
  logic                 stale_clk;

  mvp_clock_gate u_stale_gate (
      .clk_i    (clk_i),
      .en_i     (drain_done_i),
      .test_en_i(1'b0),
      .clk_o    (stale_clk)
  );

  always_ff @(posedge stale_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else begin
      stale_q <= stale_i;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  logic        out_valid_q;
  logic        done_q;
  logic        done_d;
  core_power_t out_q;
  logic        out_clk;

  assign done_d = power_write && (product_tag_q.core == LastCore);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      done_q      <= 1'b0;
    end else begin
      out_valid_q <= power_write;
      done_q      <= done_d;
    end
  end

  mvp_clock_gate u_out_gate (
      .clk_i    (clk_i),
      .en_i     (power_write),
      .test_en_i(1'b0),
      .clk_o    (out_clk)
  );

  always_ff @(posedge out_clk) begin
    out_q <= '{core: product_tag_q.core, power: power};
  end

  assign dyn_valid_o = out_valid_q;
  assign dyn_o       = out_q;
  assign done_o      = done_q;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_est
    assign est_o[core] = '{
            act_sum: act_sum[core],
            dyn_power: dyn_power[core],
            stale: stale_q[core],
            ratio: ratio_q[core]
        };
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `MVP_ASSERT(a_one_slot, $onehot0(issue_onehot), clk_i, rst_ni)
  `MVP_ASSERT(a_power_after_beats, norm_en |-> !beats_ahead && !accumulate, clk_i, rst_ni)
  `MVP_ASSERT(a_power_after_factors, norm_en |-> factors_ready && !pass_run_q, clk_i, rst_ni)
  `MVP_ASSERT(a_pass_only_with_rails, pass_run_q |-> CORE_RAIL_EN, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Beat stream
  logic                      expect_valid_q;
  core_idx_t                 expect_core_q;
  logic      [EventIdxW-1:0] expect_event_q;
  logic                      drained_q;
  logic                      beat_in_order;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q <= 1'b0;
      expect_core_q  <= '0;
      expect_event_q <= '0;
    end else if (beat_valid_i) begin
      expect_valid_q <= !beat_i.last;
      expect_core_q  <= beat_i.core;
      expect_event_q <= beat_i.event_idx + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= 1'b0;
    end else if (interval_start_i) begin
      drained_q <= 1'b0;
    end else if (drain_done_i) begin
      drained_q <= 1'b1;
    end
  end

  `MVP_ASSUME(m_beat_event, beat_valid_i |-> beat_i.event_idx <= LastEvent, clk_i, rst_ni)
  if (NUM_CORES < MaxCores) begin : g_core_range
    `MVP_ASSUME(m_beat_core, beat_valid_i |-> beat_i.core <= LastCore, clk_i, rst_ni)
  end

  assign beat_in_order = (beat_i.event_idx == '0)
                      || (expect_valid_q && (beat_i.core == expect_core_q)
                          && (beat_i.event_idx == expect_event_q));

  `MVP_ASSUME(m_beat_order, beat_valid_i |-> beat_in_order, clk_i, rst_ni)
  `MVP_ASSUME(m_beat_last, beat_valid_i && beat_i.last |-> beat_i.event_idx == LastEvent, clk_i,
              rst_ni)
  `MVP_ASSUME(m_beat_in_drain, beat_valid_i |-> !drain_done_i && !drained_q && !interval_start_i,
              clk_i, rst_ni)
  `MVP_ASSUME(m_drain_done_once, drain_done_i |-> !drained_q, clk_i, rst_ni)

  // Results once per interval
  localparam logic [NUM_CORES-1:0] LastMask = 1 << (NUM_CORES - 1);

  logic                 started_q;
  logic                 done_seen_q;
  logic [NUM_CORES-1:0] emitted_q;
  logic [NUM_CORES-1:0] emitted_core;

  assign emitted_core = NUM_CORES'(1) << dyn_o.core;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q   <= 1'b0;
      done_seen_q <= 1'b0;
      emitted_q   <= '0;
    end else if (interval_start_i) begin
      started_q   <= 1'b1;
      done_seen_q <= 1'b0;
      emitted_q   <= '0;
    end else begin
      if (done_o) begin
        done_seen_q <= 1'b1;
      end
      if (dyn_valid_o) begin
        emitted_q <= emitted_q | emitted_core;
      end
    end
  end

  `MVP_ASSERT(a_done_once, done_o |-> !done_seen_q && !interval_start_i, clk_i, rst_ni)
  `MVP_ASSERT(a_done_each_interval, interval_start_i && started_q |-> done_seen_q, clk_i, rst_ni)
  `MVP_ASSERT(a_power_once, dyn_valid_o |-> !(|(emitted_q & emitted_core)) && !interval_start_i,
              clk_i, rst_ni)
  `MVP_ASSERT(a_power_each_core, interval_start_i && started_q |-> &emitted_q, clk_i, rst_ni)
  `MVP_ASSERT(a_done_with_last,
              done_o |-> dyn_valid_o && (dyn_o.core == LastCore) && ((emitted_q | LastMask) == '1),
              clk_i, rst_ni)

  // Idle from done until the next interval
  logic busy;

  assign busy = beat_valid_q || multiply_valid_q || product_valid_q || norm_valid_q || out_valid_q
             || tail_pending_q || (seq_q != SeqIdle) || pass_run_q;

  `MVP_ASSERT(a_idle_after_done, done_seen_q |-> !busy, clk_i, rst_ni)
`endif

  // ==========================================================================
  // Cover points
  // ==========================================================================
`ifndef SYNTHESIS
  logic [NUM_CORES-1:0] cover_wide;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_cover
    assign cover_wide[core] = act_sum[core][ActSumW-1];
  end

  `MVP_COVER(c_act_sum_wide, done_o && (|cover_wide), clk_i, rst_ni)
  `MVP_COVER(c_stale_core_estimate, done_o && (|stale_q), clk_i, rst_ni)
`endif

endmodule
