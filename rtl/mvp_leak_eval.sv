// ============================================================================
// mvp_leak_eval.sv : leakage evaluator requests and responses
// ============================================================================

module mvp_leak_eval
  import mvp_pkg::*;
#(
    parameter int unsigned ExponentW = 10
) (
    input  logic                        clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        interval_start_i,
    input  logic                        exp_load_i,
    input  logic        [ EvalArgW-1:0] exp_arg_i,
    input  logic        [ EvalTagW-1:0] exp_tag_i,
    input  logic signed [ExponentW-1:0] exp_exponent_i,
    input  logic                        exp_theta_i,
    input  logic                        recip_load_i,
    input  logic        [ EvalArgW-1:0] recip_arg_i,
    input  logic        [ EvalTagW-1:0] recip_tag_i,
    output logic                        eval_req_valid_o,
    input  logic                        eval_req_ready_i,
    output eval_req_t                   eval_req_o,
    input  logic                        eval_rsp_valid_i,
    input  eval_rsp_t                   eval_rsp_i,
    output logic                        result_wait_o,
    output logic        [ EvalArgW-1:0] result_o,
    output logic        [ EvalTagW-1:0] result_tag_o,
    output logic signed [ExponentW-1:0] result_exponent_o,
    output logic                        result_theta_o,
    output logic                        recip_valid_o,
    output logic        [ EvalTagW-1:0] recip_tag_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoPtrW  = 2;
  // verilog_format: on

  typedef logic [EvalTagW-1:0] tag_t;
  typedef logic signed [ExponentW-1:0] exponent_t;

  // Evaluator request awaiting its response
  typedef struct packed {
    func_e     func;
    logic      theta;
    tag_t      tag;
    exponent_t exponent;
  } pending_t;

  // ==========================================================================
  // Evaluator requests
  // ==========================================================================
  logic      request_valid_q;
  eval_req_t request_q;
  logic      request_load;
  eval_req_t request_d;
  pending_t  pending_d;
  logic      clk_request;

  assign request_load = exp_load_i || recip_load_i;

  always_comb begin
    request_d = '{func: FuncExp2, arg: exp_arg_i, tag: exp_tag_i};
    pending_d = '{func: FuncExp2, theta: exp_theta_i, tag: exp_tag_i, exponent: exp_exponent_i};
    if (!exp_load_i) begin
      request_d = '{func: FuncRecip, arg: recip_arg_i, tag: recip_tag_i};
      pending_d = '{func: FuncRecip, theta: 1'b0, tag: recip_tag_i, exponent: '0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
    end else if (request_load) begin
      request_valid_q <= 1'b1;
    end else if (eval_req_ready_i) begin
      request_valid_q <= 1'b0;
    end
  end

  mvp_clock_gate u_gate_request (
      .clk_i    (clk_i),
      .en_i     (request_load),
      .test_en_i(1'b0),
      .clk_o    (clk_request)
  );

  always_ff @(posedge clk_request) begin
    request_q <= request_d;
  end

  assign eval_req_valid_o = request_valid_q;
  assign eval_req_o       = request_q;

  // ==========================================================================
  // Requests awaiting a response
  // ==========================================================================
  pending_t [FifoDepth-1:0] pending_q;
  logic     [ FifoPtrW-1:0] write_ptr_q;
  logic     [ FifoPtrW-1:0] read_ptr_q;
  logic     [   FifoPtrW:0] pending_count_q;
  pending_t                 pending_head;
  logic                     response;
  logic                     clk_pending;

  assign response     = eval_rsp_valid_i && (eval_rsp_i.client == 1'(ClientLeak));
  assign pending_head = pending_q[read_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q     <= '0;
      read_ptr_q      <= '0;
      pending_count_q <= '0;
    end else if (request_load || response) begin
      if (request_load) begin
        write_ptr_q <= write_ptr_q + FifoPtrW'(1);
      end
      if (response) begin
        read_ptr_q <= read_ptr_q + FifoPtrW'(1);
      end
      pending_count_q <= pending_count_q + (FifoPtrW + 1)'(request_load)
          - (FifoPtrW + 1)'(response);
    end
  end

  mvp_clock_gate u_gate_pending (
      .clk_i    (clk_i),
      .en_i     (request_load),
      .test_en_i(1'b0),
      .clk_o    (clk_pending)
  );

  always_ff @(posedge clk_pending) begin
    pending_q[write_ptr_q] <= pending_d;
  end

  // ==========================================================================
  // Responses
  // ==========================================================================
  logic                     exp_response;
  logic                     result_wait_q;
  logic      [EvalArgW-1:0] result_q;
  tag_t                     result_tag_q;
  exponent_t                result_exponent_q;
  logic                     result_theta_q;
  logic                     clk_result;

  assign exp_response  = response && (pending_head.func == FuncExp2);
  assign recip_valid_o = response && (pending_head.func == FuncRecip);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_wait_q <= 1'b0;
    end else begin
      result_wait_q <= exp_response;
    end
  end

  mvp_clock_gate u_gate_result (
      .clk_i    (clk_i),
      .en_i     (exp_response),
      .test_en_i(1'b0),
      .clk_o    (clk_result)
  );

  always_ff @(posedge clk_result) begin
    result_q          <= eval_rsp_i.result[EvalArgW-1:0];
    result_tag_q      <= pending_head.tag;
    result_exponent_q <= pending_head.exponent;
    result_theta_q    <= pending_head.theta;
  end

  assign result_wait_o     = result_wait_q;
  assign result_o          = result_q;
  assign result_tag_o      = result_tag_q;
  assign result_exponent_o = result_exponent_q;
  assign result_theta_o    = result_theta_q;
  assign recip_tag_o       = pending_head.tag;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `MVP_ASSERT(a_req_hold, eval_req_valid_o && !eval_req_ready_i |=> eval_req_valid_o && $stable
                          (eval_req_o), clk_i, rst_ni)
  `MVP_ASSERT(a_req_no_overrun, request_load |-> !request_valid_q || eval_req_ready_i, clk_i,
              rst_ni)
  `MVP_ASSERT(a_req_one_source, !(exp_load_i && recip_load_i), clk_i, rst_ni)

  // The allocator posts its weight reciprocal without waiting, because a
  // leakage request never follows another in the next cycle
  `MVP_ASSERT(a_req_spaced, eval_req_valid_o |=> !eval_req_valid_o, clk_i, rst_ni)
  `MVP_ASSERT(a_pending_room,
              request_load |-> (pending_count_q < (FifoPtrW + 1)'(FifoDepth)) || response, clk_i,
              rst_ni)
  `MVP_ASSERT(a_rsp_requested, response |-> pending_count_q != '0, clk_i, rst_ni)
  `MVP_ASSERT(a_rsp_in_order, response |-> eval_rsp_i.tag == pending_head.tag, clk_i, rst_ni)
  `MVP_ASSERT(a_exp_range, exp_response |-> eval_rsp_i.result[EvalResW-1], clk_i, rst_ni)
  `MVP_ASSERT(a_idle_at_start,
              interval_start_i |-> !request_valid_q && (pending_count_q == '0) && !result_wait_q,
              clk_i, rst_ni)

endmodule
