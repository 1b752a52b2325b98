// ============================================================================
// mvp_dvfs_rail.sv : rail regulator handshake, timeout and floor
// ============================================================================

module mvp_dvfs_rail
  import mvp_pkg::*;
  import mvp_dvfs_pkg::*;
#(
    parameter bit CORE_RAIL_EN = 1'b1
) (
    input  logic        clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  timer_t      reg_timeout_i,
    input  logic        reg_fault_i,
    // VMAX is applied elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input  vf_group_t   vf_active_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        boot_issue_i,
    input  logic        boot_safe_i,
    input  logic        boot_step_i,
    input  logic        boot_restart_i,
    input  logic        raise_i,
    input  logic        lower_i,
    input  vcode_t      goal_i,
    input  vcode_t      held_floor_i,
    output vcode_t      rail_vcode_o,
    output logic        rail_req_o,
    input  logic        rail_ack_i,
    output vcode_t      ack_o,
    output logic        idle_o,
    output logic        quiet_o,
    output logic        lower_pending_o,
    output boot_count_t boot_count_o,
    output logic        reg_timeout_o,
    output vcode_t      rail_floor_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Local types and constants
  // ==========================================================================
  // Rail floor sums, and the code they saturate at
  // verilog_format: off
  localparam int unsigned FloorW  = VcodeW + 2;
  localparam vcode_t      VmaxMax = '1;
  // verilog_format: on

  typedef logic [FloorW-1:0] floor_t;

  // Rail boot code, raised by HEADROOM with per-core rails
  localparam vcode_t RailBootVcode = boot_rail_vcode(CORE_RAIL_EN);

  // ==========================================================================
  // Rail handshake
  // ==========================================================================
  vcode_t      rail_ack_q;
  vcode_t      rail_code_q;
  logic        rail_req_q;
  timer_t      rail_timer_q;
  logic        rail_reported_q;
  boot_count_t rail_boot_q;
  logic        rail_idle;
  logic        rail_ack_seen_q;
  logic        rail_quiet;
  logic        rail_acked;
  logic        rail_lower_pending;
  logic        rail_expired;
  logic        rail_en;
  logic        rail_clk;
  logic        reg_timeout_q;

  assign rail_idle  = !rail_req_q && !rail_ack_i;
  assign rail_acked = rail_req_q && rail_ack_i;

  // The adoption rules take the acknowledge of the cycle before, to keep the
  // input port off the path to every issue. Reset takes it as high.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_ack_seen_q <= 1'b1;
    end else begin
      rail_ack_seen_q <= rail_ack_i;
    end
  end

  assign rail_quiet = !rail_req_q && !rail_ack_seen_q;
  assign rail_lower_pending = rail_req_q && (rail_code_q < rail_ack_q);

  assign rail_expired = rail_req_q && !rail_ack_i && !rail_reported_q && (reg_timeout_i != '0) &&
      ({1'b0, rail_timer_q} + (TimerW + 1)'(1) >= {1'b0, reg_timeout_i});

  assign rail_en = boot_issue_i || raise_i || lower_i || rail_acked ||
      (rail_req_q && !rail_reported_q) || boot_restart_i;

  mvp_clock_gate u_rail_gate (
      .clk_i    (clk_i),
      .en_i     (rail_en),
      .test_en_i(1'b0),
      .clk_o    (rail_clk)
  );

  always_ff @(posedge rail_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_ack_q      <= RailBootVcode;
      rail_code_q     <= RailBootVcode;
      rail_req_q      <= 1'b0;
      rail_timer_q    <= '0;
      rail_reported_q <= 1'b0;
      rail_boot_q     <= '0;
    end else begin
      // Issue
      if (boot_issue_i) begin
        rail_req_q      <= 1'b1;
        rail_code_q     <= boot_safe_i ? VmaxReset : RailBootVcode;
        rail_timer_q    <= '0;
        rail_reported_q <= 1'b0;
      end else if (raise_i || lower_i) begin
        rail_req_q      <= 1'b1;
        rail_code_q     <= goal_i;
        rail_timer_q    <= '0;
        rail_reported_q <= 1'b0;
      end

      // Acknowledge
      if (rail_acked) begin
        rail_req_q <= 1'b0;
        rail_ack_q <= rail_code_q;
        if (boot_step_i) begin
          rail_boot_q <= rail_boot_q + boot_count_t'(1);
        end
      end else if (rail_req_q && !rail_reported_q) begin
        if (rail_timer_q != '1) begin
          rail_timer_q <= rail_timer_q + timer_t'(1);
        end
        if (rail_expired) begin
          rail_reported_q <= 1'b1;
        end
      end

      // Fresh count for the boot code
      if (boot_restart_i) begin
        rail_boot_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_timeout_q <= 1'b0;
    end else begin
      reg_timeout_q <= rail_expired;
    end
  end

  // ==========================================================================
  // Rail floor
  // ==========================================================================
  // The lowest rail code the sequencer can reach now. HEADROOM reads zero
  // without per-core rails. The code of RATIO_MIN is registered apart,
  // because it changes only with the active group.
  vcode_t floor_headroom;
  floor_t floor_sum;
  vcode_t floor_min_d;
  vcode_t floor_min_q;
  vcode_t floor_base;
  vcode_t floor_d;
  vcode_t floor_q;
  logic   floor_load;
  logic   floor_clk;

  assign floor_headroom = CORE_RAIL_EN ? vf_active_i.headroom : '0;
  assign floor_sum = floor_t'(vf_active_i.codes[vf_active_i.ratio_min]) +
      floor_t'(vf_active_i.guard) + floor_t'(floor_headroom);
  assign floor_min_d = (floor_sum > floor_t'(VmaxMax)) ? VmaxMax : floor_sum[VcodeW-1:0];

  always_comb begin
    floor_base = floor_min_q;
    if (reg_fault_i && (rail_ack_q > floor_base)) begin
      floor_base = rail_ack_q;
    end
  end

  if (CORE_RAIL_EN) begin : g_floor_held
    assign floor_d = (held_floor_i > floor_base) ? held_floor_i : floor_base;
  end else begin : g_floor_held
    // The held cores' floor is zero without per-core rails
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_held;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_held = |held_floor_i;
    assign floor_d     = floor_base;
  end

  assign floor_load = (floor_d != floor_q) || (floor_min_d != floor_min_q);

  mvp_clock_gate u_floor_gate (
      .clk_i    (clk_i),
      .en_i     (floor_load),
      .test_en_i(1'b0),
      .clk_o    (floor_clk)
  );

  always_ff @(posedge floor_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_min_q <= RailBootVcode;
      floor_q     <= RailBootVcode;
    end else begin
      floor_min_q <= floor_min_d;
      floor_q     <= floor_d;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign rail_vcode_o    = rail_code_q;
  assign rail_req_o      = rail_req_q;
  assign ack_o           = rail_ack_q;
  assign idle_o          = rail_idle;
  assign quiet_o         = rail_quiet;
  assign lower_pending_o = rail_lower_pending;
  assign boot_count_o    = rail_boot_q;
  assign reg_timeout_o   = reg_timeout_q;
  assign rail_floor_o    = floor_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Four-phase handshake
  `MVP_ASSERT(a_rail_hold, rail_req_o && !rail_ack_i |=> rail_req_o && $stable(rail_vcode_o),
              clk_i, rst_ni)
  `MVP_ASSERT(a_rail_drop, rail_req_o && rail_ack_i |=> !rail_req_o, clk_i, rst_ni)
  `MVP_ASSERT(a_rail_wait, !rail_req_o && rail_ack_i |=> !rail_req_o, clk_i, rst_ni)
`endif

  // ==========================================================================
  // Cover points
  // ==========================================================================
`ifndef SYNTHESIS
  // Acknowledge after the timeout was reported
  `MVP_COVER(c_rail_late_ack, rail_req_o && rail_ack_i && rail_reported_q, clk_i, rst_ni)
`endif

endmodule
