// ============================================================================
// mvp_alloc_htable.sv : allocator leakage current table and its build
// ============================================================================

module mvp_alloc_htable
  import mvp_pkg::*;
  import mvp_alloc_pkg::*;
(
    input  logic                      clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      start_i,
    input  logic                      table_changed_i,
    input  vf_table_t                 codes_i,
    input  vcode_t                    guard_i,
    input  logic      [         15:0] coef_v_i,
    input  vcode_t                    v0_i,
    output logic                      post_o,
    output logic                      post_recip_o,
    output logic      [ EvalArgW-1:0] post_arg_o,
    input  logic                      post_ready_i,
    input  logic                      exp_return_i,
    input  logic                      recip_return_i,
    input  logic      [ EvalResW-1:0] result_i,
    output logic                      busy_o,
    output htab_t     [NumRatios-1:0] htab_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Local types and constants
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned VoltW     = VcodeW + 1;
  localparam int unsigned ExponentW = 27;
  localparam int unsigned WholeW    = ExponentW - EvalArgW;
  localparam int unsigned PosW      = 4;
  localparam int unsigned IndexW    = RatioW + 1;
  localparam int unsigned ProductW  = 2 * EvalResW;
  localparam int unsigned ScaledW   = ProductW + 8;
  localparam int unsigned WideW     = ScaledW + HtabW;
  localparam int unsigned RightW    = 6;
  localparam int unsigned Depth     = 4;
  localparam int unsigned PtrW      = $clog2(Depth);
  localparam int unsigned FracShift = 20;
  // verilog_format: on

  // verilog_format: off
  typedef logic [VoltW-1:0]                  volt_t;
  typedef logic signed [ExponentW-1:0]       exponent_t;
  typedef logic signed [WholeW-1:0]          whole_t;
  typedef logic [PosW-1:0]                   pos_t;
  typedef logic [IndexW-1:0]                 index_t;
  typedef logic [ProductW-1:0]               product_t;
  typedef logic [ScaledW-1:0]                scaled_t;
  typedef logic [WideW-1:0]                  wide_t;
  typedef logic [PtrW-1:0]                   ptr_t;
  // verilog_format: on

  typedef struct packed {
    whole_t whole;
    pos_t   position;
  } entry_scale_t;

  function automatic pos_t leading_one(input volt_t value);
    pos_t position;
    position = '0;
    for (int b = 0; b < VoltW; b++) begin
      if (value[b]) begin
        position = pos_t'(b);
      end
    end
    return position;
  endfunction

  function automatic volt_t volt_of(input ratio_t ratio);
    return volt_t'(codes_i[ratio]) + volt_t'(guard_i);
  endfunction

  // ==========================================================================
  // Build control
  // ==========================================================================
  // The table is dirty after reset and after any change of its inputs, and
  // a start cycle that finds it dirty or still building begins a new build.
  // A change in the start cycle itself counts for the next run.
  logic         dirty_q;
  logic         build_q;
  logic         build_start;
  logic         build_done;
  logic         work_clk;
  logic   [1:0] prime_q;
  index_t       post_index_q;
  logic         half_q;
  index_t       write_index_q;

  assign build_start = start_i && (dirty_q || build_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q <= 1'b1;
      build_q <= 1'b0;
    end else begin
      dirty_q <= table_changed_i || (dirty_q && !start_i);
      if (build_start) begin
        build_q <= 1'b1;
      end else if (build_done) begin
        build_q <= 1'b0;
      end
    end
  end

  mvp_clock_gate u_work_gate (
      .clk_i    (clk_i),
      .en_i     (build_start || build_q),
      .test_en_i(1'b0),
      .clk_o    (work_clk)
  );

  // ==========================================================================
  // Requests
  // ==========================================================================
  // Each entry posts 2^x of its exponent fraction, then 1/x of its code. The
  // operands of the next entry are formed while the present one posts, and
  // two cycles of priming after the start form those of entry 0, because the
  // sampled group settles only in the cycle after the start.
  volt_t                 volt_next_q;
  exponent_t             exponent_q;
  pos_t                  position_q;
  logic        [   15:0] mantissa_q;
  logic        [   15:0] mantissa_post_q;
  logic                  exp_accept;
  logic                  recip_accept;
  logic                  posting;

  logic signed [VoltW:0] volt_step;

  assign volt_step    = $signed({1'b0, volt_next_q}) - $signed({2'b00, v0_i});
  assign posting      = build_q && !start_i && (prime_q == '0) && (half_q || !post_index_q[RatioW]);
  assign exp_accept   = posting && !half_q && post_ready_i;
  assign recip_accept = posting && half_q && post_ready_i;

  always_ff @(posedge work_clk) begin
    if (build_start) begin
      prime_q      <= 2'd2;
      post_index_q <= '0;
      half_q       <= 1'b0;
    end else begin
      if (prime_q != '0) begin
        prime_q <= prime_q - 2'd1;
      end
      if (exp_accept) begin
        post_index_q    <= post_index_q + index_t'(1);
        half_q          <= 1'b1;
        mantissa_post_q <= mantissa_q;
      end
      if (recip_accept) begin
        half_q <= 1'b0;
      end
    end

    // Operands of the entry to post next
    if (prime_q == 2'd2) begin
      volt_next_q <= volt_of('0);
    end else if (exp_accept) begin
      volt_next_q <= volt_of(ratio_t'(post_index_q + index_t'(1)));
    end
    exponent_q <= $signed(coef_v_i) * volt_step;
    position_q <= leading_one(volt_next_q);
    mantissa_q <= 16'(({volt_next_q, 16'd0}) >> leading_one(volt_next_q));
  end

  assign post_o       = posting;
  assign post_recip_o = half_q;
  assign post_arg_o   = half_q ? mantissa_post_q : exponent_q[EvalArgW-1:0];

  // ==========================================================================
  // Scale of each posted entry, in posting order
  // ==========================================================================
  entry_scale_t [Depth-1:0] scale_q;
  ptr_t                     push_q;
  ptr_t                     pop_q;

  always_ff @(posedge work_clk) begin
    if (build_start) begin
      push_q <= '0;
      pop_q  <= '0;
    end else begin
      if (exp_accept) begin
        scale_q[push_q] <= '{whole: whole_t'(exponent_q >>> EvalArgW), position: position_q};
        push_q          <= push_q + ptr_t'(1);
      end
      if (recip_return_i) begin
        pop_q <= pop_q + ptr_t'(1);
      end
    end
  end

  // ==========================================================================
  // Entries
  // ==========================================================================
  // The two results of an entry are multiplied, then scaled by 200, then
  // shifted by the whole part of the exponent less 20 and the code's
  // position, and saturated to 16 bits.
  logic         [EvalResW-1:0] exp_result_q;
  logic         [         1:0] stage_q;
  product_t                    product_q;
  scaled_t                     scaled_q;
  entry_scale_t [         1:0] entry_scale_q;

  logic signed  [    WholeW:0] shift;
  logic signed  [    WholeW:0] right_signed;
  logic         [  RightW-1:0] right;
  wide_t                       wide;
  htab_t                       entry;

  assign shift        = (WholeW + 1)'(entry_scale_q[1].whole) - (WholeW + 1)'(FracShift)
      - (WholeW + 1)'(entry_scale_q[1].position);
  assign right_signed = (WholeW + 1)'(HtabW) - shift;
  assign right = RightW'(right_signed);
  assign wide = {scaled_q, HtabW'(0)} >> right;

  always_comb begin
    entry = '0;
    if (right_signed < 0) begin
      entry = (scaled_q != '0) ? '1 : '0;
    end else if (right_signed < (WholeW + 1)'(WideW)) begin
      entry = (wide[WideW-1:HtabW] != '0) ? '1 : wide[HtabW-1:0];
    end
  end

  assign build_done = build_q && stage_q[1] && (write_index_q == index_t'(NumRatios - 1));

  always_ff @(posedge work_clk) begin
    if (build_start) begin
      stage_q       <= '0;
      write_index_q <= '0;
    end else begin
      stage_q <= {stage_q[0], recip_return_i};
      if (stage_q[1]) begin
        write_index_q <= write_index_q + index_t'(1);
      end
    end

    if (exp_return_i) begin
      exp_result_q <= result_i;
    end
    if (recip_return_i) begin
      product_q        <= exp_result_q * result_i;
      entry_scale_q[0] <= scale_q[pop_q];
    end
    if (stage_q[0]) begin
      scaled_q         <= (scaled_t'(product_q) << 7) + (scaled_t'(product_q) << 6)
          + (scaled_t'(product_q) << 3);
      entry_scale_q[1] <= entry_scale_q[0];
    end
  end

  // Table, written only while it is built. Each entry sits behind its own
  // clock gate, so its flops load the new entry without a hold multiplexer.
  htab_t [NumRatios-1:0] htab_q;
  logic                  table_write;

  assign table_write = stage_q[1] && build_q;

  for (genvar r = 0; r < NumRatios; r++) begin : g_entry
    logic  entry_clk;
    htab_t entry_q;

    mvp_clock_gate u_entry_gate (
        .clk_i    (clk_i),
        .en_i     (table_write && (write_index_q == index_t'(r))),
        .test_en_i(1'b0),
        .clk_o    (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry_q <= entry;
    end

    assign htab_q[r] = entry_q;
  end

  assign busy_o = build_q;
  assign htab_o = htab_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [PtrW:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (build_start) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + (PtrW + 1)'(exp_accept) - (PtrW + 1)'(recip_return_i);
    end
  end

  `MVP_ASSERT(a_scale_depth, build_q |-> in_flight_q <= (PtrW + 1)'(Depth), clk_i, rst_ni)
  `MVP_ASSERT(a_recip_after_exp, recip_return_i |-> build_q, clk_i, rst_ni)
`endif

endmodule
