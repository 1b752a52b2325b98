// ============================================================================
// tb_func_eval.sv : exhaustive testbench for the function evaluator
// ============================================================================

module tb_func_eval;
  import mvp_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int unsigned Latency = 3;
  localparam int unsigned NumArgs = 1 << EvalArgW;
  localparam int unsigned NumRequests = 2 * NumArgs;
  localparam int unsigned PhaseCycles = 1024;
  localparam int unsigned TimeoutCycles = 8 * NumRequests;
  localparam int unsigned ReportLimit = 10;
  localparam real Scale = 65536.0;

  typedef logic [EvalArgW-1:0] arg_t;
  typedef logic [EvalTagW-1:0] tag_t;

  typedef struct packed {
    func_e func;
    arg_t  arg;
  } item_t;

  typedef struct {
    logic        client;
    tag_t        tag;
    item_t       item;
    int unsigned cycle;
  } expect_t;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic                        clk;
  logic                        rst_n;
  logic      [EvalClients-1:0] req_valid;
  logic      [EvalClients-1:0] req_ready;
  eval_req_t [EvalClients-1:0] req;
  logic                        rsp_valid;
  eval_rsp_t                   rsp;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  mvp_func_eval u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_i      (req),
      .rsp_valid_o(rsp_valid),
      .rsp_o      (rsp)
  );

  // --------------------------------------------------------------------------
  // Stimulus source
  // --------------------------------------------------------------------------
  item_t        pending      [EvalClients] [$];
  tag_t         next_tag     [EvalClients];
  logic  [31:0] random_state;

  // xorshift32, so the run is the same on every simulator
  function automatic logic [31:0] next_random(input logic [31:0] state);
    logic [31:0] value;
    value = state ^ (state << 13);
    value = value ^ (value >> 17);
    value = value ^ (value << 5);
    return value;
  endfunction

  function automatic logic draw(input int unsigned percent);
    random_state = next_random(random_state);
    return (random_state % 100) < percent;
  endfunction

  // Both functions interleaved, each request given to a random client
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = 32'h2545F491 ^ seed;
    for (int unsigned n = 0; n < NumRequests; n++) begin
      item_t item;
      item.func = n[0] ? FuncRecip : FuncExp2;
      item.arg  = arg_t'(n >> 1);
      pending[draw(50)].push_back(item);
    end
  end

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------
  function automatic real exact_value(input item_t item);
    real x;
    x = real'(item.arg) / Scale;
    if (item.func == FuncExp2) return $pow(2.0, x);
    return 1.0 / (1.0 + x);
  endfunction

  // --------------------------------------------------------------------------
  // Checker state
  // --------------------------------------------------------------------------
  expect_t                       expected     [          $];
  int unsigned                   cycle;
  int unsigned                   errors;
  int unsigned                   checked      [          2];
  int unsigned                   next_nearest [          2];
  int unsigned                   unfaithful   [          2];
  real                           max_error    [          2];
  string                         names        [          2];
  int unsigned                   accepted     [EvalClients];
  int unsigned                   collisions;
  int unsigned                   idle_cycles;
  int unsigned                   longest_run;
  int unsigned                   run_length;
  int                            latency_seen;
  logic        [EvalClients-1:0] taken;
  int unsigned                   issue_percent[EvalClients];

  assign taken = req_valid & req_ready;

  // Issue rates change every phase, the two clients on different periods
  always_comb begin
    case ((cycle / PhaseCycles) % 4)
      0: issue_percent[ClientLeak] = 100;
      1: issue_percent[ClientLeak] = 60;
      2: issue_percent[ClientLeak] = 20;
      default: issue_percent[ClientLeak] = 90;
    endcase
    case ((cycle / PhaseCycles) % 3)
      0: issue_percent[ClientAlloc] = 100;
      1: issue_percent[ClientAlloc] = 70;
      default: issue_percent[ClientAlloc] = 30;
    endcase
  end

  function automatic void fail(input string message);
    if (errors < ReportLimit) $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  function automatic void check_result(input expect_t exp, input eval_rsp_t got);
    real         exact;
    real         scaled;
    real         lower;
    real         error;
    int unsigned value;
    int unsigned index;
    logic        faithful;

    index  = (exp.item.func == FuncExp2) ? 0 : 1;
    exact  = exact_value(exp.item);
    scaled = exact * Scale;
    lower  = $floor(scaled);
    value  = int'(got.result);

    if (scaled == lower) faithful = (real'(value) == lower);
    else faithful = (real'(value) == lower) || (real'(value) == lower + 1.0);
    if (!faithful) begin
      unfaithful[index]++;
      fail($sformatf(
           "%s arg 0x%04h result 0x%05h, exact value %.6f LSB",
           exp.item.func.name(),
           exp.item.arg,
           got.result,
           scaled
           ));
    end

    if (real'(value) != $floor(scaled + 0.5)) next_nearest[index]++;
    error = (real'(value) > scaled) ? real'(value) - scaled : scaled - real'(value);
    if (error > max_error[index]) max_error[index] = error;
    checked[index]++;
  endfunction

  // --------------------------------------------------------------------------
  // Drive and check, sampling the values before each rising edge
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // Ready rule: client 0 always, client 1 only when client 0 is idle
      if (req_ready[ClientLeak] !== 1'b1) fail("leakage client not ready");
      if (req_ready[ClientAlloc] !== !req_valid[ClientLeak]) begin
        fail("allocator ready does not follow the leakage request");
      end

      if (taken[ClientLeak] && taken[ClientAlloc]) fail("two requests taken in one cycle");
      if (&req_valid) collisions <= collisions + 1;

      if (|taken) begin
        run_length <= run_length + 1;
        if (run_length + 1 > longest_run) longest_run <= run_length + 1;
      end else begin
        run_length  <= 0;
        idle_cycles <= idle_cycles + 1;
      end

      // Record accepted requests in issue order
      for (int c = 0; c < EvalClients; c++) begin
        if (taken[c]) begin
          expected.push_back('{client: 1'(c), tag: req[c].tag,
                             item: '{func: req[c].func, arg: req[c].arg}, cycle: cycle});
          accepted[c] <= accepted[c] + 1;
        end
      end

      // Responses
      if (rsp_valid) begin
        if (expected.size() == 0) begin
          fail("response with no request outstanding");
        end else begin
          expect_t exp;
          exp = expected.pop_front();
          if (rsp.client !== exp.client || rsp.tag !== exp.tag) begin
            fail($sformatf(
                 "response client %0d tag %0d, expected client %0d tag %0d",
                 rsp.client,
                 rsp.tag,
                 exp.client,
                 exp.tag
                 ));
          end
          if (latency_seen < 0) latency_seen <= int'(cycle - exp.cycle);
          if (cycle - exp.cycle != Latency) begin
            fail($sformatf("latency %0d cycles", cycle - exp.cycle));
          end
          check_result(exp, rsp);
        end
      end

      // Next request per client, held while the allocator is stalled
      for (int c = 0; c < EvalClients; c++) begin
        if (taken[c]) void'(pending[c].pop_front());
        if (req_valid[c] && !taken[c]) begin
          req_valid[c] <= 1'b1;
        end else if (pending[c].size() != 0 && draw(issue_percent[c])) begin
          req_valid[c] <= 1'b1;
          req[c].func  <= pending[c][0].func;
          req[c].arg   <= pending[c][0].arg;
          req[c].tag   <= next_tag[c];
          next_tag[c]  <= next_tag[c] + 1'b1;
        end else begin
          req_valid[c] <= 1'b0;
        end
      end
    end else begin
      if (rsp_valid !== 1'b0) fail("response valid during reset");
    end
  end

  // --------------------------------------------------------------------------
  // Sequence and summary
  // --------------------------------------------------------------------------
  initial begin
    names        = '{"2^x", "1/x"};
    rst_n        = 1'b0;
    req_valid    = '0;
    cycle        = 0;
    errors       = 0;
    collisions   = 0;
    idle_cycles  = 0;
    longest_run  = 0;
    run_length   = 0;
    latency_seen = -1;
    for (int i = 0; i < 2; i++) begin
      checked[i]      = 0;
      next_nearest[i] = 0;
      unfaithful[i]   = 0;
      max_error[i]    = 0.0;
    end
    for (int c = 0; c < EvalClients; c++) begin
      next_tag[c] = '0;
      accepted[c] = 0;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    wait ((pending[ClientLeak].size() == 0 && pending[ClientAlloc].size() == 0
           && req_valid == '0 && expected.size() == 0) || cycle > TimeoutCycles);
    repeat (Latency + 2) @(posedge clk);

    if (cycle > TimeoutCycles) fail("timed out");
    if (expected.size() != 0) fail($sformatf("%0d responses missing", expected.size()));
    for (int i = 0; i < 2; i++) begin
      if (checked[i] != NumArgs) fail($sformatf("%s: %0d results checked", names[i], checked[i]));
    end
    if (accepted[ClientLeak] == 0 || accepted[ClientAlloc] == 0 || collisions == 0) begin
      fail("stimulus did not exercise both clients and collisions");
    end

    $display("func_eval: latency %0d cycles", latency_seen);
    for (int i = 0; i < 2; i++) begin
      $display(
          "func_eval: %s %0d results, %0d not faithful, %0d next-nearest (%.2f %%), max error %.4f ulp",
          names[i], checked[i], unfaithful[i], next_nearest[i],
          100.0 * real'(next_nearest[i]) / real'(checked[i]), max_error[i]);
    end
    $display("func_eval: %0d cycles, client 0 %0d and client 1 %0d requests, %0d collisions",
             cycle, accepted[ClientLeak], accepted[ClientAlloc], collisions);
    $display("func_eval: %0d idle cycles, longest back-to-back run %0d", idle_cycles, longest_run);

    if (errors != 0) begin
      $fatal(1, "func_eval: FAIL, %0d errors", errors);
    end
    $display("func_eval: PASS");
    $finish;
  end

endmodule
