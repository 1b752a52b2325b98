// ============================================================================
// tb_gls.sv : netlist reset from unknown state
// ============================================================================

`timescale 1ns / 1ps

module tb_gls
  import mvp_pkg::*;
#(
    parameter int unsigned NUM_CORES = 4
);

  localparam int unsigned ResetCycles = 8;

  // Two control periods at the reset PERIOD_M1 of 7, so the interval and
  // control-period units run from their unknown datapath state at least once
  localparam int unsigned PeriodIntervals = 8;
  localparam int unsigned RunCycles = 2 * PeriodIntervals * IntervalCycles + 64;
  localparam int unsigned ControlW = 2 + NUM_CORES * (5 + ThrottleW + RatioW + VcodeW) + VcodeW + 3;

  logic                         clk;
  logic                         rst_n;
  logic         [         31:0] apb_prdata;
  logic                         apb_pready;
  logic                         apb_pslverr;
  sensor_code_t [NUM_CORES-1:0] droop_code;
  logic         [NUM_CORES-1:0] snap_req;
  logic         [NUM_CORES-1:0] snap_ready;
  logic         [NUM_CORES-1:0] stretch;
  throttle_t    [NUM_CORES-1:0] throttle;
  ratio_t       [NUM_CORES-1:0] ratio;
  logic         [NUM_CORES-1:0] ratio_req;
  vcode_t                       rail_vcode;
  logic                         rail_req;
  vcode_t       [NUM_CORES-1:0] core_vcode;
  logic         [NUM_CORES-1:0] core_vreq;
  logic                         irq;
  logic                         shutdown_req;

  // Sensors at full margin, every other input idle
  assign droop_code = '1;

  mvp_pcu u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .apb_psel_i    (1'b0),
      .apb_penable_i (1'b0),
      .apb_pwrite_i  (1'b0),
      .apb_paddr_i   ('0),
      .apb_pwdata_i  ('0),
      .apb_pstrb_i   ('0),
      .apb_pprot_i   ('0),
      .apb_prdata_o  (apb_prdata),
      .apb_pready_o  (apb_pready),
      .apb_pslverr_o (apb_pslverr),
      .droop_code_i  (droop_code),
      .temp_code_i   ('0),
      .temp_valid_i  ('0),
      .snap_req_o    (snap_req),
      .snap_valid_i  ('0),
      .snap_ready_o  (snap_ready),
      .snap_count_i  ('0),
      .snap_last_i   ('0),
      .stretch_o     (stretch),
      .throttle_o    (throttle),
      .ratio_o       (ratio),
      .ratio_req_o   (ratio_req),
      .ratio_ack_i   ('0),
      .rail_vcode_o  (rail_vcode),
      .rail_req_o    (rail_req),
      .rail_ack_i    (1'b0),
      .core_vcode_o  (core_vcode),
      .core_vreq_o   (core_vreq),
      .core_vack_i   ('0),
      .irq_o         (irq),
      .shutdown_req_o(shutdown_req)
  );

  // Read data is not control state and is only reported
  wire [ControlW-1:0] control = {
    apb_pready,
    apb_pslverr,
    snap_req,
    snap_ready,
    stretch,
    throttle,
    ratio,
    ratio_req,
    rail_vcode,
    rail_req,
    core_vcode,
    core_vreq,
    irq,
    shutdown_req
  };

  initial clk = 1'b0;
  always #0.87 clk = ~clk;

  int unsigned checked;
  int unsigned failures;

  // Names the unknown groups, so the first failures point at a unit
  function automatic string unknown_outputs();
    string names;
    names = "";
    if ((^{apb_pready, apb_pslverr}) === 1'bx) names = {names, " apb"};
    if ((^snap_req) === 1'bx) names = {names, " snap_req_o"};
    if ((^snap_ready) === 1'bx) names = {names, " snap_ready_o"};
    if ((^stretch) === 1'bx) names = {names, " stretch_o"};
    if ((^throttle) === 1'bx) names = {names, " throttle_o"};
    if ((^ratio) === 1'bx) names = {names, " ratio_o"};
    if ((^ratio_req) === 1'bx) names = {names, " ratio_req_o"};
    if ((^{rail_vcode, rail_req}) === 1'bx) names = {names, " rail"};
    if ((^{core_vcode, core_vreq}) === 1'bx) names = {names, " core_vreg"};
    if (irq === 1'bx) names = {names, " irq_o"};
    if (shutdown_req === 1'bx) names = {names, " shutdown_req_o"};
    return names;
  endfunction

  task automatic check_known(input string phase, input int unsigned cycle);
    checked++;
    if ((^control) === 1'bx) begin
      failures++;
      if (failures <= 10) begin
        $display("gls-error: %s, cycle %0d, unknown:%s", phase, cycle, unknown_outputs());
      end
    end
  endtask

  initial begin
    checked  = 0;
    failures = 0;
    rst_n    = 1'b0;

    // Reset asserted from the first instant, with every flop unknown
    repeat (ResetCycles) @(posedge clk);
    #0.2;
    check_known("in reset", 0);

    @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 1; cycle <= RunCycles; cycle++) begin
      @(posedge clk);
      #0.2;
      check_known("after reset", cycle);
    end

    if ((^control) === 1'bx) begin
      $display("gls-info: unknown in the last cycle:%s", unknown_outputs());
    end
    if ((^apb_prdata) === 1'bx) begin
      $display("gls-info: apb_prdata_o unknown after reset");
    end
    if (failures == 0) begin
      $display("gls-pass: %0d samples of every control output known", checked);
    end else begin
      $display("gls-fail: %0d of %0d samples had an unknown control output", failures, checked);
    end
    $finish;
  end

endmodule
