// ============================================================================
// mvp_func_eval.sv : pipelined 2^x and 1/x table interpolator
// ============================================================================

module mvp_func_eval
  import mvp_pkg::*;
  import mvp_func_eval_table::*;
(
    input  logic                        clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic      [EvalClients-1:0] req_valid_i,
    output logic      [EvalClients-1:0] req_ready_o,
    input  eval_req_t [EvalClients-1:0] req_i,
    output logic                        rsp_valid_o,
    output eval_rsp_t                   rsp_o
);

  `include "mvp_assert.svh"

  // --------------------------------------------------------------------------
  // Local types
  // --------------------------------------------------------------------------
  localparam int unsigned Latency = 3;
  // The carry-save tree below is written out for this many partial products
  localparam int unsigned TreeProducts = 9;

  // verilog_format: off
  typedef logic [EvalTagW-1:0] tag_t;
  typedef logic [EvalResW-1:0] result_t;
  typedef logic [LowW-1:0]     low_t;
  // verilog_format: on

  typedef struct packed {
    logic client;
    tag_t tag;
  } meta_t;

  typedef struct packed {
    sum_t sum;
    sum_t carry;
  } csa_t;

  if (LowW != TreeProducts) begin : g_tree_check
    $error("mvp_func_eval: carry-save tree expects %0d low bits", TreeProducts);
  end

  // 3:2 compressor over whole rows, carries weighted one place up
  function automatic csa_t compress(input sum_t a, input sum_t b, input sum_t c);
    csa_t row;
    row.sum   = a ^ b ^ c;
    row.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return row;
  endfunction

  // --------------------------------------------------------------------------
  // Arbitration
  // --------------------------------------------------------------------------
  logic      [EvalClients-1:0] grant;
  logic                        accept;
  logic                        winner;
  eval_req_t                   request;

  assign grant[ClientLeak]        = req_valid_i[ClientLeak];
  assign grant[ClientAlloc]       = req_valid_i[ClientAlloc] & ~req_valid_i[ClientLeak];

  assign req_ready_o[ClientLeak]  = 1'b1;
  assign req_ready_o[ClientAlloc] = ~req_valid_i[ClientLeak];

  assign accept                   = |grant;
  assign winner                   = grant[ClientLeak] ? 1'(ClientLeak) : 1'(ClientAlloc);
  assign request                  = req_i[winner];

  // --------------------------------------------------------------------------
  // Stage 1: table lookup
  // --------------------------------------------------------------------------
  entry_t                            lookup_entry;
  low_t                              lookup_low;
  logic   [EvalArgW-RecipIndexW-1:0] recip_low;

  assign recip_low = ~request.arg[EvalArgW-RecipIndexW-1:0];

  // 1/x falls across a segment, so it is interpolated down from the segment
  // end with the inverted low bits, which keeps every partial product positive
  always_comb begin
    if (request.func == FuncExp2) begin
      lookup_entry = exp2_entry(request.arg[EvalArgW-1-:Exp2IndexW]);
      lookup_low   = low_t'(request.arg[EvalArgW-Exp2IndexW-1:0]);
    end else begin
      lookup_entry = recip_entry(request.arg[EvalArgW-1-:RecipIndexW]);
      lookup_low   = low_t'(recip_low);
    end
  end

  logic   s1_valid_q;
  meta_t  s1_meta_q;
  func_e  s1_func_q;
  entry_t s1_entry_q;
  low_t   s1_low_q;
  logic   s1_clk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= accept;
    end
  end

  mvp_clock_gate u_s1_gate (
      .clk_i    (clk_i),
      .en_i     (accept),
      .test_en_i(1'b0),
      .clk_o    (s1_clk)
  );

  always_ff @(posedge s1_clk) begin
    s1_meta_q  <= '{client: winner, tag: request.tag};
    s1_func_q  <= request.func;
    s1_entry_q <= lookup_entry;
    s1_low_q   <= lookup_low;
  end

  // --------------------------------------------------------------------------
  // Stage 2: carry-save tree
  // --------------------------------------------------------------------------
  sum_t [TreeProducts-1:0] partial;
  sum_t                    intercept;
  sum_t                    constant;

  always_comb begin
    for (int i = 0; i < TreeProducts; i++) begin
      partial[i] = s1_low_q[i] ? sum_t'(s1_entry_q.slope) << (i + SlopeShift) : '0;
    end
  end

  assign intercept = sum_t'(s1_entry_q.intercept);
  assign constant  = (s1_func_q == FuncExp2) ? Exp2Constant : RecipConstant;

  // Eleven rows to two in five levels, the table rows joining at level 3
  csa_t [2:0] level1;
  csa_t [1:0] level2;
  csa_t [1:0] level3;
  csa_t       level4;
  csa_t       level5;

  assign level1[0] = compress(partial[0], partial[1], partial[2]);
  assign level1[1] = compress(partial[3], partial[4], partial[5]);
  assign level1[2] = compress(partial[6], partial[7], partial[8]);

  assign level2[0] = compress(level1[0].sum, level1[0].carry, level1[1].sum);
  assign level2[1] = compress(level1[1].carry, level1[2].sum, level1[2].carry);

  assign level3[0] = compress(level2[0].sum, level2[0].carry, level2[1].sum);
  assign level3[1] = compress(level2[1].carry, intercept, constant);

  assign level4    = compress(level3[0].sum, level3[0].carry, level3[1].sum);

  assign level5    = compress(level4.sum, level4.carry, level3[1].carry);

  logic  s2_valid_q;
  meta_t s2_meta_q;
  csa_t  s2_rows_q;
  logic  s2_clk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  mvp_clock_gate u_s2_gate (
      .clk_i    (clk_i),
      .en_i     (s1_valid_q),
      .test_en_i(1'b0),
      .clk_o    (s2_clk)
  );

  always_ff @(posedge s2_clk) begin
    s2_meta_q <= s1_meta_q;
    s2_rows_q <= level5;
  end

  // --------------------------------------------------------------------------
  // Stage 3: carry-propagate add and rounding
  // --------------------------------------------------------------------------
  // The rounding constant is already in the tree, so the result is a slice
  result_t   result;
  logic      rsp_valid_q;
  eval_rsp_t rsp_q;
  logic      rsp_clk;

  assign result = result_t'((s2_rows_q.sum + s2_rows_q.carry) >> SumFracW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= s2_valid_q;
    end
  end

  mvp_clock_gate u_rsp_gate (
      .clk_i    (clk_i),
      .en_i     (s2_valid_q),
      .test_en_i(1'b0),
      .clk_o    (rsp_clk)
  );

  always_ff @(posedge rsp_clk) begin
    rsp_q <= '{client: s2_meta_q.client, tag: s2_meta_q.tag, result: result};
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `MVP_ASSERT(a_one_grant, $onehot0(grant), clk_i, rst_ni)
  `MVP_ASSERT(a_leak_ready, req_ready_o[ClientLeak], clk_i, rst_ni)

`ifndef SYNTHESIS
  logic      alloc_stalled;
  eval_req_t alloc_request;

  assign alloc_stalled = req_valid_i[ClientAlloc] && !req_ready_o[ClientAlloc];
  assign alloc_request = req_i[ClientAlloc];

  `MVP_ASSUME(m_alloc_hold, alloc_stalled |=> req_valid_i[ClientAlloc] && $stable(alloc_request),
              clk_i, rst_ni)

  // Reference delay line, for the response checks only
  logic  [Latency-1:0] shadow_valid_q;
  meta_t [Latency-1:0] shadow_meta_q;
  func_e [Latency-1:0] shadow_func_q;
  meta_t               rsp_meta;
  logic                result_in_range;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
    end else begin
      shadow_valid_q <= {shadow_valid_q[Latency-2:0], accept};
    end
  end

  always_ff @(posedge clk_i) begin
    shadow_meta_q <= {shadow_meta_q[Latency-2:0], meta_t'{client: winner, tag: request.tag}};
    shadow_func_q <= {shadow_func_q[Latency-2:0], request.func};
  end

  assign rsp_meta = '{client: rsp_o.client, tag: rsp_o.tag};

  always_comb begin
    if (shadow_func_q[Latency-1] == FuncExp2) begin
      result_in_range = rsp_o.result[EvalResW-1];
    end else begin
      result_in_range = (rsp_o.result >= result_t'(1 << (EvalResW - 2)))
                     && (rsp_o.result <= result_t'(1 << (EvalResW - 1)));
    end
  end

  `MVP_ASSERT(a_rsp_latency, rsp_valid_o == shadow_valid_q[Latency-1], clk_i, rst_ni)
  `MVP_ASSERT(a_rsp_order, rsp_valid_o |-> rsp_meta == shadow_meta_q[Latency-1], clk_i, rst_ni)
  `MVP_ASSERT(a_rsp_range, rsp_valid_o |-> result_in_range, clk_i, rst_ni)
`endif

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  `MVP_COVER(c_clients_collide, &req_valid_i, clk_i, rst_ni)
  `MVP_COVER(c_alloc_waits, req_valid_i[ClientAlloc] && !req_ready_o[ClientAlloc], clk_i, rst_ni)
`endif

endmodule
