// ============================================================================
// tb_dvfs_rails.sv : DVFS sequencer testbench with per-core rails
// ============================================================================

// The model computes in int, and the checker keeps its own state with
// blocking assignments in clocked processes
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
module tb_dvfs_rails #(
    parameter int unsigned NUM_CORES = 4
);
  import mvp_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned BootHandshakes = 2;
  localparam int unsigned SettleQuiet    = 48;
  localparam int unsigned SettleLimit    = 60000;
  localparam int unsigned ErrorLimit     = 20;
  localparam int unsigned DefaultPeriod  = 97;
  localparam int unsigned StableSpan     = 8;
  // A new group is searched for RMAX and every core's code target looked up
  // again, one core per cycle, before the targets settle
  localparam int unsigned TargetSpan     = 2 * NUM_CORES + 24;
  localparam int unsigned SoakRounds     = 300;
  localparam longint      MaxRunCycles   = 6_000_000;
  // verilog_format: on

  // Resynchronization steps
  typedef enum int unsigned {
    StepWaitLow  = 0,
    StepRailSafe = 1,
    StepCoreSafe = 2,
    StepRatio    = 3,
    StepCoreBoot = 4,
    StepRailBoot = 5,
    StepDone     = 6
  } step_e;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                        clk;
  // Starts high, so the first reset is an edge for the asynchronous resets
  logic                        rst_n = 1'b1;
  logic                        boundary;
  logic                        auto_mode;
  logic                        cfg_written;
  logic        [         15:0] reg_timeout;
  logic        [         15:0] clk_timeout;
  logic        [         15:0] vreg_timeout;
  logic                        reg_fault;
  logic        [NUM_CORES-1:0] core_fault;
  vf_group_t                   vf_active;
  vf_group_t                   vf_shadow;
  logic                        vf_pending;
  logic                        vf_adopt;
  ratio_t      [NUM_CORES-1:0] sw_target;
  target_set_t                 auto_target;
  logic                        auto_valid;
  vcode_t                      rail_vcode;
  logic                        rail_req;
  logic                        rail_ack;
  ratio_t      [NUM_CORES-1:0] ratio;
  logic        [NUM_CORES-1:0] ratio_req;
  logic        [NUM_CORES-1:0] ratio_ack;
  vcode_t      [NUM_CORES-1:0] core_vcode;
  logic        [NUM_CORES-1:0] core_vreq;
  logic        [NUM_CORES-1:0] core_vack;
  logic                        reg_timeout_pulse;
  logic                        clk_timeout_pulse;
  logic        [NUM_CORES-1:0] core_timeout_pulse;
  rail_dvfs_t                  rail_status;
  core_dvfs_t  [NUM_CORES-1:0] core_status;
  core_vreg_t  [NUM_CORES-1:0] vreg_status;
  vcode_t                      rail_floor;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  mvp_dvfs_seq #(
      .NUM_CORES   (NUM_CORES),
      .CORE_RAIL_EN(1'b1)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .boundary_i         (boundary),
      .auto_mode_i        (auto_mode),
      .cfg_written_i      (cfg_written),
      .reg_timeout_i      (reg_timeout),
      .clk_timeout_i      (clk_timeout),
      .core_timeout_i     (vreg_timeout),
      .reg_fault_i        (reg_fault),
      .core_fault_i       (core_fault),
      .vf_active_i        (vf_active),
      .vf_shadow_i        (vf_shadow),
      .vf_pending_i       (vf_pending),
      .vf_adopt_o         (vf_adopt),
      .sw_target_i        (sw_target),
      .auto_target_i      (auto_target),
      .auto_target_valid_i(auto_valid),
      .rail_vcode_o       (rail_vcode),
      .rail_req_o         (rail_req),
      .rail_ack_i         (rail_ack),
      .ratio_o            (ratio),
      .ratio_req_o        (ratio_req),
      .ratio_ack_i        (ratio_ack),
      .core_vcode_o       (core_vcode),
      .core_vreq_o        (core_vreq),
      .core_vack_i        (core_vack),
      .reg_timeout_o      (reg_timeout_pulse),
      .clk_timeout_o      (clk_timeout_pulse),
      .core_timeout_o     (core_timeout_pulse),
      .rail_status_o      (rail_status),
      .core_status_o      (core_status),
      .core_vreg_status_o (vreg_status),
      .rail_floor_o       (rail_floor)
  );

  // ==========================================================================
  // Regulator, core regulators and clock generators
  // ==========================================================================
  // Voltages fall as soon as a request is seen and rise only with the
  // acknowledge, ratios the other way round
  logic               rail_hang;
  int unsigned        rail_lat_min;
  int unsigned        rail_lat_max;
  int unsigned        rail_drop_max;
  vcode_t             rail_real;
  int unsigned        rail_errors;
  logic               clk_hang      [NUM_CORES];
  int unsigned        clk_lat_min   [NUM_CORES];
  int unsigned        clk_lat_max   [NUM_CORES];
  int unsigned        clk_drop_max  [NUM_CORES];
  ratio_t             ratio_real    [NUM_CORES];
  int unsigned        clk_errors    [NUM_CORES];
  logic               vreg_hang     [NUM_CORES];
  int unsigned        vreg_lat_min  [NUM_CORES];
  int unsigned        vreg_lat_max  [NUM_CORES];
  int unsigned        vreg_drop_max [NUM_CORES];
  vcode_t             core_real     [NUM_CORES];
  vcode_t             core_high     [NUM_CORES];
  int unsigned        vreg_errors   [NUM_CORES];
  logic        [31:0] seed;

  tb_dvfs_responder #(
      .WIDTH   (VcodeW),
      .EARLY_UP(1'b0),
      .POWER_ON(BootRailVcode)
  ) u_regulator (
      .clk_i     (clk),
      .dut_rst_ni(rst_n),
      .req_i     (rail_req),
      .code_i    (rail_vcode),
      .hang_i    (rail_hang),
      .lat_min_i (rail_lat_min),
      .lat_max_i (rail_lat_max),
      .drop_max_i(rail_drop_max),
      .seed_i    (seed ^ 32'h5EED_0001),
      .ack_o     (rail_ack),
      .value_o   (rail_real),
      .errors_o  (rail_errors)
  );

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_plant
    tb_dvfs_responder #(
        .WIDTH   (RatioW),
        .EARLY_UP(1'b1),
        .POWER_ON(BootRatio)
    ) u_clock_gen (
        .clk_i     (clk),
        .dut_rst_ni(rst_n),
        .req_i     (ratio_req[core]),
        .code_i    (ratio[core]),
        .hang_i    (clk_hang[core]),
        .lat_min_i (clk_lat_min[core]),
        .lat_max_i (clk_lat_max[core]),
        .drop_max_i(clk_drop_max[core]),
        .seed_i    (seed ^ (32'h9E37_79B9 * (core + 1))),
        .ack_o     (ratio_ack[core]),
        .value_o   (ratio_real[core]),
        .errors_o  (clk_errors[core])
    );

    tb_dvfs_responder #(
        .WIDTH   (VcodeW),
        .EARLY_UP(1'b0),
        .POWER_ON(BootVcode)
    ) u_core_reg (
        .clk_i     (clk),
        .dut_rst_ni(rst_n),
        .req_i     (core_vreq[core]),
        .code_i    (core_vcode[core]),
        .hang_i    (vreg_hang[core]),
        .lat_min_i (vreg_lat_min[core]),
        .lat_max_i (vreg_lat_max[core]),
        .drop_max_i(vreg_drop_max[core]),
        .seed_i    (seed ^ (32'h85EB_CA6B * (core + 7))),
        .ack_o     (core_vack[core]),
        .value_o   (core_real[core]),
        .errors_o  (vreg_errors[core])
    );

    // A core regulator that is slewing up may already be anywhere up to its
    // new code, which is the worst case for the headroom
    assign core_high[core] = (u_core_reg.state != 2'd0
        && u_core_reg.latched > core_real[core]) ? u_core_reg.latched : core_real[core];
  end

  // ==========================================================================
  // Register file stand-in
  // ==========================================================================
  logic                        commit_pulse;
  logic                        fault_clear_pulse;
  logic        [NUM_CORES-1:0] core_fault_clear;
  int unsigned                 boundary_period;
  int unsigned                 boundary_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vf_active      <= vf_reset_group(1'b1);
      vf_pending     <= 1'b0;
      reg_fault      <= 1'b0;
      core_fault     <= '0;
      boundary_count <= 0;
    end else begin
      if (vf_adopt) begin
        vf_active  <= vf_shadow;
        vf_pending <= 1'b0;
      end else if (commit_pulse) begin
        vf_pending <= 1'b1;
      end
      if (reg_timeout_pulse) begin
        reg_fault <= 1'b1;
      end else if (fault_clear_pulse) begin
        reg_fault <= 1'b0;
      end
      // A hardware set wins over a clear in the same cycle
      core_fault     <= (core_fault & ~core_fault_clear) | core_timeout_pulse;
      boundary_count <= (boundary_count + 1 >= boundary_period) ? 0 : boundary_count + 1;
    end
  end

  assign boundary = (boundary_count == 0);

  ratio_t [NUM_CORES-1:0] sw_target_seen;
  logic                   auto_mode_seen;
  logic   [         15:0] spare_lfsr;

  always @(posedge clk) begin
    sw_target_seen <= sw_target;
    auto_mode_seen <= auto_mode;
    spare_lfsr     <= (spare_lfsr == '0) ? 16'hACE1 :
        {spare_lfsr[14:0], spare_lfsr[15] ^ spare_lfsr[13] ^ spare_lfsr[12] ^ spare_lfsr[10]};
  end

  assign cfg_written = (sw_target != sw_target_seen) || (auto_mode != auto_mode_seen) ||
      (spare_lfsr[3:0] == 4'd0);

  // ==========================================================================
  // Reference model
  // ==========================================================================
  function automatic int unsigned need_of(input vf_group_t group, input int unsigned r);
    /* verilator no_inline_task */
    return int'(group.codes[r]) + int'(group.guard);
  endfunction

  function automatic int unsigned max_of(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  function automatic int unsigned min_of(input int unsigned a, input int unsigned b);
    return (a < b) ? a : b;
  endfunction

  // Highest ratio whose core code fits under VMAX less HEADROOM
  function automatic int unsigned rmax_of(input vf_group_t group);
    /* verilator no_inline_task */
    int unsigned top;
    top = 0;
    for (int r = 0; r < NumRatios; r++) begin
      if (need_of(group, r) + group.headroom > group.vmax) break;
      top = r;
    end
    return top;
  endfunction

  function automatic int unsigned clamp_of(input vf_group_t group, input int unsigned raw);
    /* verilator no_inline_task */
    int unsigned value;
    value = raw;
    if (value > rmax_of(group)) value = rmax_of(group);
    if (value < group.ratio_min) value = group.ratio_min;
    return value;
  endfunction

  // Ratio 0 of both groups at the larger HEADROOM under the lower VMAX
  function automatic logic zero_fits(input vf_group_t first, input vf_group_t second);
    return max_of(need_of(first, 0), need_of(second, 0)) +
        max_of(first.headroom, second.headroom) <= min_of(first.vmax, second.vmax);
  endfunction

  // Commit check of the register file with per-core rails
  function automatic logic commit_ok(input vf_group_t shadow, input vf_group_t active);
    /* verilator no_inline_task */
    for (int r = 0; r + 1 < NumRatios; r++) begin
      if (shadow.codes[r+1] < shadow.codes[r]) return 1'b0;
    end
    if (shadow.vmax > VmaxReset) return 1'b0;
    if (need_of(shadow, shadow.ratio_min) + shadow.headroom > shadow.vmax) return 1'b0;
    if (shadow.headroom > shadow.vmax) return 1'b0;
    if (shadow.vmax - shadow.headroom > ResyncCoreVcode) return 1'b0;
    return zero_fits(shadow, active);
  endfunction

  // Legality with one group, or with both while an adoption is under way
  function automatic int unsigned need_both(input logic both, input int unsigned r);
    return both ? max_of(need_of(vf_active, r), need_of(vf_shadow, r)) : need_of(vf_active, r);
  endfunction

  function automatic int unsigned headroom_both(input logic both);
    return both ? max_of(vf_active.headroom, vf_shadow.headroom) : vf_active.headroom;
  endfunction

  // Clock and core-regulator timeouts count ticks of P cycles
  function automatic int unsigned tick_period(input int unsigned timeout);
    /* verilator no_inline_task */
    int unsigned period;
    period = 1;
    while (64 * period * 2 <= timeout) period = period * 2;
    return period;
  endfunction

  function automatic int unsigned timeout_deadline(input int unsigned timeout);
    /* verilator no_inline_task */
    return timeout + 2 * tick_period(timeout) - 2;
  endfunction

  ratio_t tb_auto[NUM_CORES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int core = 0; core < NUM_CORES; core++) tb_auto[core] <= RatioMinReset;
    end else if (auto_valid) begin
      for (int core = 0; core < NUM_CORES; core++) tb_auto[core] <= auto_target.ratio[core];
    end
  end

  function automatic int unsigned model_target(input int unsigned core);
    int unsigned raw;
    raw = auto_mode ? tb_auto[core] : sw_target[core];
    return clamp_of(vf_active, raw);
  endfunction

  function automatic int unsigned model_code(input int unsigned core);
    return need_of(vf_active, model_target(core));
  endfunction

  // ==========================================================================
  // Checker state
  // ==========================================================================
  int unsigned errors;
  longint      checked_port;
  longint      checked_plant;
  longint      checked_floor;
  longint      ratio_requests;
  longint      core_requests;
  longint      rail_requests;
  int unsigned adoptions;
  int unsigned boots;
  int unsigned core_timeouts_seen;
  int unsigned clk_timeouts_seen;
  int unsigned reg_timeouts_seen;

  // Acknowledged state as the sequencer holds it, taken from the ports
  int unsigned tb_rail_ack;
  int unsigned tb_core_ack        [NUM_CORES];
  int unsigned tb_ratio_ack       [NUM_CORES];

  // Request ages for the timeout windows, which hold for requests during
  // which the timeout is not written
  int unsigned clk_age            [NUM_CORES];
  logic        clk_open           [NUM_CORES];
  int unsigned vreg_age           [NUM_CORES];
  int unsigned clk_limit          [NUM_CORES];
  int unsigned vreg_limit         [NUM_CORES];
  logic        vreg_open          [NUM_CORES];

  // Resynchronization model
  step_e       step;
  logic        all_low_seen;
  int unsigned rail_hs;
  int unsigned rail_rq;
  int unsigned core_hs            [NUM_CORES];
  int unsigned core_rq            [NUM_CORES];
  int unsigned ratio_hs           [NUM_CORES];
  int unsigned ratio_rq           [NUM_CORES];
  logic        armed;

  // Group in force before the last reset, under which the plants must stay
  // legal until the ratios are brought down
  vf_group_t   pre_reset_group;

  // Adoption: cores already legal under both groups must stay so
  logic        both_ok            [NUM_CORES];

  // Stability of the compared status values
  int unsigned floor_stable;
  int unsigned floor_model_q;
  int unsigned target_stable;
  int unsigned rail_target_stable;
  int unsigned rail_target_q;

  // Previous sample, the cycle in which a new request was decided
  logic        p_rail_req;
  int unsigned p_rail_code;
  int unsigned p_rail_ack;
  logic        p_core_req         [NUM_CORES];
  int unsigned p_core_code        [NUM_CORES];
  int unsigned p_core_ack         [NUM_CORES];
  logic        p_ratio_req        [NUM_CORES];
  int unsigned p_ratio            [NUM_CORES];
  int unsigned p_ratio_ack        [NUM_CORES];
  logic        p_clk_timed_out    [NUM_CORES];
  logic        p_core_fault       [NUM_CORES];
  logic        p_reg_hold;
  logic        p_adopting;
  logic        p_boot_done;
  logic        p_all_low_seen;
  step_e       p_step;

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "tb_dvfs_rails: too many errors");
    end
  endtask

  task automatic reset_tracking();
    tb_rail_ack        = BootRailVcode;
    step               = StepWaitLow;
    all_low_seen       = 1'b0;
    rail_hs            = 0;
    rail_rq            = 0;
    armed              = 1'b0;
    floor_stable       = 0;
    target_stable      = 0;
    rail_target_stable = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      tb_core_ack[core]  = BootVcode;
      tb_ratio_ack[core] = BootRatio;
      clk_open[core]     = 1'b0;
      clk_age[core]      = 0;
      vreg_open[core]    = 1'b0;
      vreg_age[core]     = 0;
      core_hs[core]      = 0;
      core_rq[core]      = 0;
      ratio_hs[core]     = 0;
      ratio_rq[core]     = 0;
      both_ok[core]      = 1'b0;
    end
  endtask

  // Lower of the acknowledged code and any requested code, and the higher
  function automatic int unsigned rail_low();
    return (rail_req && rail_vcode < tb_rail_ack) ? rail_vcode : tb_rail_ack;
  endfunction

  function automatic int unsigned core_low(input int unsigned core);
    return (core_vreq[core] && core_vcode[core] < tb_core_ack[core]) ? core_vcode[core] :
        tb_core_ack[core];
  endfunction

  function automatic int unsigned core_up(input int unsigned core);
    return (core_vreq[core] && core_vcode[core] > tb_core_ack[core]) ? core_vcode[core] :
        tb_core_ack[core];
  endfunction

  function automatic int unsigned freq_of(input int unsigned core);
    return (ratio_req[core] && ratio[core] > tb_ratio_ack[core]) ? ratio[core] : tb_ratio_ack[core];
  endfunction

  // ==========================================================================
  // Invariant, both parts per core
  // ==========================================================================
  task automatic check_invariant();
    logic both;
    logic legal;
    both = rail_status.adopting || vf_adopt;

    // Ports, from the acknowledged state and the requests
    for (int core = 0; core < NUM_CORES; core++) begin
      if (need_of(vf_active, freq_of(core)) > core_low(core)) begin
        fail($sformatf(
             "ports: core %0d ratio %0d needs %0d, core code %0d",
             core,
             freq_of(
                 core
             ),
             need_of(
                 vf_active, freq_of(core)
             ),
             core_low(
                 core
             )
             ));
      end
      if (core_up(core) + vf_active.headroom > rail_low()) begin
        fail($sformatf(
             "ports: core %0d code %0d with headroom %0d above rail %0d",
             core,
             core_up(
                 core
             ),
             vf_active.headroom,
             rail_low()
             ));
      end

      // Once legal under both groups during an adoption, a core stays so
      legal = (need_both(1'b1, freq_of(core)) <= core_low(core)) &&
          (core_up(core) + headroom_both(1'b1) <= rail_low());
      if (both && both_ok[core] && !legal) begin
        fail($sformatf(
             "adoption: core %0d left the state both groups allow (ratio %0d code %0d rail %0d)",
             core,
             freq_of(
                 core
             ),
             core_up(
                 core
             ),
             rail_low()
             ));
      end
      both_ok[core] = both && (both_ok[core] || legal);

      // At the switch every core is legal under the new group
      if (vf_adopt && ((need_of(
              vf_shadow, freq_of(core)
          ) > core_low(
              core
          )) || (core_up(
              core
          ) + vf_shadow.headroom > rail_low()))) begin
        fail($sformatf("adoption: core %0d illegal under the new group at the switch", core));
      end
    end
    checked_port++;

    // Plants, with every slew at its worst moment
    if (armed) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (need_of(vf_active, ratio_real[core]) > core_real[core]) begin
          fail($sformatf(
               "plant: core %0d at ratio %0d needs %0d, core at %0d",
               core,
               ratio_real[core],
               need_of(
                   vf_active, ratio_real[core]
               ),
               core_real[core]
               ));
        end
        if (core_high[core] + vf_active.headroom > rail_real) begin
          fail($sformatf(
               "plant: core %0d up to %0d with headroom %0d above rail %0d",
               core,
               core_high[core],
               vf_active.headroom,
               rail_real
               ));
        end
      end
      checked_plant++;
    end
  endtask

  // ==========================================================================
  // Rules at every new request, against the cycle that decided it
  // ==========================================================================
  task automatic check_rules();
    int unsigned headroom;
    int unsigned code;
    int unsigned frequency;
    headroom = headroom_both(p_adopting);

    for (int core = 0; core < NUM_CORES; core++) begin
      // Core regulator
      if (core_vreq[core] && !p_core_req[core]) begin
        core_requests++;
        code = core_vcode[core];
        if (p_core_fault[core]) fail($sformatf("core %0d code request under VREG_FAULT", core));
        if (code > p_core_ack[core]) begin
          if (p_reg_hold) fail($sformatf("core %0d code rise under REG_FAULT", core));
          if (code + headroom > tb_rail_ack) begin
            fail($sformatf(
                 "core %0d code rise to %0d with headroom %0d above acked rail %0d",
                 core,
                 code,
                 headroom,
                 tb_rail_ack
                 ));
          end
          if (p_rail_req && p_rail_code < p_rail_ack) begin
            fail($sformatf("core %0d code rise with a lower rail request outstanding", core));
          end
        end else if (code < p_core_ack[core]) begin
          if (p_clk_timed_out[core]) begin
            fail($sformatf("core %0d code decrease while its clock request is TIMED_OUT", core));
          end
          frequency = (p_ratio_req[core] && p_ratio[core] > p_ratio_ack[core]) ? p_ratio[core] :
              p_ratio_ack[core];
          if (need_both(p_adopting, frequency) > code) begin
            fail($sformatf(
                 "core %0d code decrease to %0d below the need %0d of ratio %0d",
                 core,
                 code,
                 need_both(
                     p_adopting, frequency
                 ),
                 frequency
                 ));
          end
        end
      end

      // Clock generator
      if (ratio_req[core] && !p_ratio_req[core]) begin
        ratio_requests++;
        if (ratio[core] > p_ratio_ack[core]) begin
          if (p_reg_hold) fail($sformatf("core %0d ratio rise under REG_FAULT", core));
          if (p_core_fault[core]) fail($sformatf("core %0d ratio rise under VREG_FAULT", core));
          if (need_both(p_adopting, ratio[core]) > tb_core_ack[core]) begin
            fail($sformatf(
                 "core %0d ratio rise to %0d needs %0d above acked core code %0d",
                 core,
                 ratio[core],
                 need_both(
                     p_adopting, ratio[core]
                 ),
                 tb_core_ack[core]
                 ));
          end
          if (p_core_req[core] && p_core_code[core] < p_core_ack[core]) begin
            fail($sformatf("core %0d ratio rise with a lower core code request outstanding", core));
          end
        end
      end
    end

    // Rail
    if (rail_req && !p_rail_req) begin
      rail_requests++;
      code = rail_vcode;
      if (p_reg_hold) fail("rail request under REG_FAULT");
      if (code > vf_active.vmax) fail($sformatf("rail requested at %0d above VMAX", code));
      if (p_adopting && code > p_rail_ack && code > min_of(vf_active.vmax, vf_shadow.vmax)) begin
        fail($sformatf("rail raised to %0d above the lower VMAX while adopting", code));
      end
      if (code < p_rail_ack) begin
        if (p_adopting) fail("rail lowered while adopting");
        for (int core = 0; core < NUM_CORES; core++) begin
          if (max_of(
                  p_core_ack[core], (p_core_req[core] ? p_core_code[core] : 0)
              ) + headroom > code) begin
            fail($sformatf(
                 "rail lowered to %0d under core %0d code %0d plus headroom %0d",
                 code,
                 core,
                 max_of(
                     p_core_ack[core], p_core_req[core] ? p_core_code[core] : 0
                 ),
                 headroom
                 ));
          end
        end
      end
    end
  endtask

  // ==========================================================================
  // Resynchronization, step by step
  // ==========================================================================
  task automatic check_resync();
    logic done;

    // Until the ratio step the plants keep the frequency legal under the
    // group of before the reset
    if (step <= StepCoreSafe) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (need_of(pre_reset_group, ratio_real[core]) > core_real[core]) begin
          fail($sformatf(
               "resync: core %0d at ratio %0d needs %0d under the group before reset, core at %0d",
               core,
               ratio_real[core],
               need_of(
                   pre_reset_group, ratio_real[core]
               ),
               core_real[core]
               ));
        end
      end
    end

    // New requests must belong to the present step
    if (rail_req && !p_rail_req) begin
      if (!p_all_low_seen) fail("resync: rail requested before every acknowledge was low");
      if (!((p_step == StepRailSafe && rail_vcode == VmaxReset)
          || (p_step == StepRailBoot && rail_vcode == BootRailVcode))) begin
        fail($sformatf("resync: rail requested at %0d in step %0d", rail_vcode, p_step));
      end
      rail_rq++;
      if (rail_rq > BootHandshakes) fail("resync: more than two rail handshakes in a step");
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      if (core_vreq[core] && !p_core_req[core]) begin
        if (!p_all_low_seen) fail("resync: core code requested before every acknowledge was low");
        if (!((p_step == StepCoreSafe && core_vcode[core] == ResyncCoreVcode)
            || (p_step == StepCoreBoot && core_vcode[core] == BootVcode))) begin
          fail($sformatf(
               "resync: core %0d code %0d requested in step %0d", core, core_vcode[core], p_step));
        end
        core_rq[core]++;
        if (core_rq[core] > BootHandshakes) fail("resync: more than two core handshakes in a step");
      end
      if (ratio_req[core] && !p_ratio_req[core]) begin
        if (!p_all_low_seen) fail("resync: ratio requested before every acknowledge was low");
        if (!(p_step == StepRatio && ratio[core] == BootRatio)) begin
          fail($sformatf(
               "resync: core %0d ratio %0d requested in step %0d", core, ratio[core], p_step));
        end
        ratio_rq[core]++;
        if (ratio_rq[core] > BootHandshakes) fail("resync: more than two ratio handshakes");
      end
    end

    // Handshakes completed
    if (rail_req && rail_ack) rail_hs++;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (core_vreq[core] && core_vack[core]) core_hs[core]++;
      if (ratio_req[core] && ratio_ack[core]) ratio_hs[core]++;
    end

    // Step advance once the second acknowledge of every handshake is in
    case (step)
      StepWaitLow: begin
        done         = !rail_ack && (ratio_ack == '0) && (core_vack == '0);
        all_low_seen = all_low_seen || done;
        done         = all_low_seen;
      end
      StepRailSafe, StepRailBoot: done = (rail_hs >= BootHandshakes);
      StepCoreSafe, StepCoreBoot: begin
        done = 1'b1;
        for (int core = 0; core < NUM_CORES; core++) done &= (core_hs[core] >= BootHandshakes);
      end
      StepRatio: begin
        done = 1'b1;
        for (int core = 0; core < NUM_CORES; core++) done &= (ratio_hs[core] >= BootHandshakes);
      end
      default:                    done = 1'b0;
    endcase
    if (done) begin
      step = step_e'(step + 1);
      // Past the ratio step the plants are at the boot point of the reset
      // group, which is what a reset before BOOT_DONE starts from
      if (step == StepCoreBoot) pre_reset_group = vf_reset_group(1'b1);
      rail_hs = 0;
      rail_rq = 0;
      for (int core = 0; core < NUM_CORES; core++) begin
        core_hs[core]  = 0;
        core_rq[core]  = 0;
        ratio_hs[core] = 0;
        ratio_rq[core] = 0;
      end
    end
  endtask

  // ==========================================================================
  // Timeouts, status and rail floor
  // ==========================================================================
  task automatic check_status();
    int unsigned floor_model;
    int unsigned target_top;
    logic        target_moved;

    for (int core = 0; core < NUM_CORES; core++) begin
      // Clock request ages against TIMED_OUT
      if (clk_open[core] && clk_limit[core] == clk_timeout) begin
        if (core_status[core].timed_out && clk_age[core] < clk_timeout && clk_timeout != 0) begin
          fail($sformatf(
               "core %0d TIMED_OUT after %0d cycles, CLK_TIMEOUT %0d",
               core,
               clk_age[core],
               clk_timeout
               ));
        end
        if (!core_status[core].timed_out && clk_timeout != 0 && clk_age[core] > timeout_deadline(
                clk_timeout
            )) begin
          fail($sformatf(
               "core %0d not TIMED_OUT after %0d cycles, CLK_TIMEOUT %0d",
               core,
               clk_age[core],
               clk_timeout
               ));
        end
      end

      // Core regulator request ages against VREG_STATUS.TIMED_OUT
      if (vreg_open[core] && vreg_limit[core] == vreg_timeout) begin
        if (vreg_status[core].timed_out && vreg_age[core] < vreg_timeout && vreg_timeout != 0) begin
          fail($sformatf(
               "core %0d VREG TIMED_OUT after %0d cycles, VREG_TIMEOUT %0d",
               core,
               vreg_age[core],
               vreg_timeout
               ));
        end
        if (!vreg_status[core].timed_out && vreg_timeout != 0 && vreg_age[core] > timeout_deadline(
                vreg_timeout
            )) begin
          fail($sformatf(
               "core %0d VREG not TIMED_OUT after %0d cycles, VREG_TIMEOUT %0d",
               core,
               vreg_age[core],
               vreg_timeout
               ));
        end
      end
      if (core_timeout_pulse[core] && !(vreg_status[core].timed_out && vreg_open[core])) begin
        fail($sformatf("core %0d core-regulator timeout pulse without TIMED_OUT", core));
      end

      // VREG_STATUS reads the handshake as DVFS_STATUS does
      if (vreg_status[core].pending != core_vreq[core]) begin
        fail($sformatf(
             "core %0d VREG_STATUS.PENDING %0b, request %0b",
             core,
             vreg_status[core].pending,
             core_vreq[core]
             ));
      end
      if (core_vreq[core] && vreg_status[core].req != core_vcode[core]) begin
        fail($sformatf(
             "core %0d VREG_STATUS.REQ_CODE %0d, requested %0d",
             core,
             vreg_status[core].req,
             core_vcode[core]
             ));
      end
      if (step == StepDone && vreg_status[core].ack != tb_core_ack[core]) begin
        fail($sformatf(
             "core %0d VREG_STATUS.ACK_CODE %0d, acknowledged %0d",
             core,
             vreg_status[core].ack,
             tb_core_ack[core]
             ));
      end
      if (step == StepDone && core_status[core].ack != tb_ratio_ack[core]) begin
        fail($sformatf(
             "core %0d ACK_RATIO %0d, acknowledged %0d",
             core,
             core_status[core].ack,
             tb_ratio_ack[core]
             ));
      end
    end
    if (step == StepDone && rail_status.ack != tb_rail_ack) begin
      fail($sformatf("RAIL_STATUS.ACK_CODE %0d, acknowledged %0d", rail_status.ack, tb_rail_ack));
    end

    if (!rail_status.boot_done) return;

    // Targets, compared once they have held for a while
    target_moved  = cfg_written || auto_valid || rail_status.adopting || vf_adopt;
    target_stable = target_moved ? 0 : target_stable + 1;
    target_top    = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      target_top = max_of(target_top, model_code(core));
      // A core whose code cannot fall holds the rail over its higher code
      if (core_fault[core] || core_status[core].timed_out) begin
        target_top = max_of(target_top, core_up(core));
      end
    end
    target_top = min_of(target_top + vf_active.headroom, vf_active.vmax);
    rail_target_stable = (target_top == rail_target_q && !target_moved) ?
        rail_target_stable + 1 : 0;
    rail_target_q = target_top;
    if (target_stable > TargetSpan) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (core_status[core].target != model_target(core)) begin
          fail($sformatf(
               "core %0d TARGET %0d, expected %0d",
               core,
               core_status[core].target,
               model_target(
                   core
               )
               ));
        end
        if (vreg_status[core].target != model_code(core)) begin
          fail($sformatf(
               "core %0d TARGET_CODE %0d, expected %0d",
               core,
               vreg_status[core].target,
               model_code(
                   core
               )
               ));
        end
      end
    end
    if (rail_target_stable > TargetSpan && rail_status.target != target_top) begin
      fail($sformatf("RAIL_STATUS.TARGET_CODE %0d, expected %0d", rail_status.target, target_top));
    end

    // Rail floor
    floor_model = need_of(vf_active, vf_active.ratio_min) + vf_active.headroom;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (core_fault[core] || core_status[core].timed_out) begin
        floor_model = max_of(floor_model, core_up(core) + vf_active.headroom);
      end
    end
    if (reg_fault) floor_model = max_of(floor_model, tb_rail_ack);
    floor_stable = (floor_model == floor_model_q && !rail_status.adopting && !vf_adopt) ?
        floor_stable + 1 : 0;
    floor_model_q = floor_model;
    if (floor_stable > StableSpan) begin
      checked_floor++;
      if (rail_floor != floor_model) begin
        fail($sformatf("rail floor %0d, expected %0d", rail_floor, floor_model));
      end
    end
  endtask

  // ==========================================================================
  // Tracking, after the checks of a cycle
  // ==========================================================================
  task automatic store_previous();
    p_rail_req     = rail_req;
    p_rail_code    = rail_vcode;
    p_rail_ack     = tb_rail_ack;
    p_reg_hold     = reg_fault || reg_timeout_pulse;
    p_adopting     = rail_status.adopting;
    p_boot_done    = rail_status.boot_done;
    p_all_low_seen = all_low_seen;
    p_step         = step;
    for (int core = 0; core < NUM_CORES; core++) begin
      p_core_req[core]      = core_vreq[core];
      p_core_code[core]     = core_vcode[core];
      p_core_ack[core]      = tb_core_ack[core];
      p_ratio_req[core]     = ratio_req[core];
      p_ratio[core]         = ratio[core];
      p_ratio_ack[core]     = tb_ratio_ack[core];
      p_clk_timed_out[core] = core_status[core].timed_out;
      p_core_fault[core]    = core_fault[core];
    end
  endtask

  // Request ages, before the previous cycle is overwritten
  task automatic update_ages();
    for (int core = 0; core < NUM_CORES; core++) begin
      if (ratio_req[core] && !p_ratio_req[core]) begin
        clk_open[core]  = 1'b1;
        clk_age[core]   = 0;
        clk_limit[core] = clk_timeout;
      end
      if (clk_open[core]) clk_age[core]++;
      if (ratio_req[core] && ratio_ack[core]) clk_open[core] = 1'b0;

      if (core_vreq[core] && !p_core_req[core]) begin
        vreg_open[core]  = 1'b1;
        vreg_age[core]   = 0;
        vreg_limit[core] = vreg_timeout;
      end
      if (vreg_open[core]) vreg_age[core]++;
      if (core_vreq[core] && core_vack[core]) vreg_open[core] = 1'b0;
    end
  endtask

  task automatic update_tracking();
    if (rail_req && rail_ack) tb_rail_ack = rail_vcode;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (core_vreq[core] && core_vack[core]) tb_core_ack[core] = core_vcode[core];
      if (ratio_req[core] && ratio_ack[core]) tb_ratio_ack[core] = ratio[core];

      if (core_timeout_pulse[core]) core_timeouts_seen++;
    end
    if (clk_timeout_pulse) clk_timeouts_seen++;
    if (reg_timeout_pulse) reg_timeouts_seen++;
    if (vf_adopt) adoptions++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (ratio_req != '0 || rail_req || core_vreq != '0 || (rail_vcode != BootRailVcode)
          || (core_vcode != {NUM_CORES{BootVcode}}) || vf_adopt || reg_timeout_pulse
          || clk_timeout_pulse || core_timeout_pulse != '0) begin
        fail("outputs not at their reset values in reset");
      end
      reset_tracking();
      store_previous();
    end else begin
      if (step != StepDone) begin
        check_resync();
        if (rail_status.boot_done) fail($sformatf("BOOT_DONE in resync step %0d", step));
        if (step == StepDone) boots++;
      end else begin
        if (!rail_status.boot_done && p_boot_done) fail("BOOT_DONE fell without a reset");
        if (rail_status.boot_done) begin
          check_rules();
          check_invariant();
          armed           = 1'b1;
          pre_reset_group = vf_adopt ? vf_shadow : vf_active;
        end
      end
      check_status();
      update_ages();
      store_previous();
      update_tracking();
    end
  end

  longint run_cycles;

  always @(posedge clk) begin
    run_cycles++;
    if (run_cycles > MaxRunCycles)
      $fatal(1, "tb_dvfs_rails: run exceeded %0d cycles", MaxRunCycles);
  end

  // ==========================================================================
  // Test helpers
  // ==========================================================================
  logic [31:0] random_state;

  function automatic logic [31:0] next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  function automatic int unsigned pick(input int unsigned low, input int unsigned high);
    return low + (next_random() % (high - low + 1));
  endfunction

  task automatic cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic set_latency(input int unsigned low, input int unsigned high);
    rail_lat_min  = low;
    rail_lat_max  = high;
    rail_drop_max = high / 4;
    for (int core = 0; core < NUM_CORES; core++) begin
      clk_lat_min[core]   = low;
      clk_lat_max[core]   = high;
      clk_drop_max[core]  = high / 4;
      vreg_lat_min[core]  = pick(0, low);
      vreg_lat_max[core]  = pick(low, high);
      vreg_drop_max[core] = pick(0, high / 4);
    end
  endtask

  task automatic set_all_targets(input int unsigned value);
    for (int core = 0; core < NUM_CORES; core++) sw_target[core] = ratio_t'(value);
  endtask

  task automatic random_targets(input int unsigned low, input int unsigned high);
    for (int core = 0; core < NUM_CORES; core++) sw_target[core] = ratio_t'(pick(low, high));
  endtask

  task automatic send_auto(input int unsigned low, input int unsigned high);
    for (int core = 0; core < MaxCores; core++) auto_target.ratio[core] = ratio_t'(pick(low, high));
    auto_valid = 1'b1;
    @(negedge clk);
    auto_valid = 1'b0;
  endtask

  task automatic clear_fault();
    fault_clear_pulse = 1'b1;
    @(negedge clk);
    fault_clear_pulse = 1'b0;
  endtask

  task automatic clear_core_faults(input logic [NUM_CORES-1:0] mask);
    core_fault_clear = mask;
    @(negedge clk);
    core_fault_clear = '0;
  endtask

  function automatic logic handshakes_idle();
    logic idle;
    idle = !rail_req && !rail_ack;
    for (int core = 0; core < NUM_CORES; core++) begin
      idle &= !ratio_req[core] && !ratio_ack[core] && !core_vreq[core] && !core_vack[core];
    end
    return idle;
  endfunction

  function automatic logic any_hang();
    logic hang;
    hang = rail_hang;
    for (int core = 0; core < NUM_CORES; core++) hang |= clk_hang[core] || vreg_hang[core];
    return hang;
  endfunction

  task automatic show_state();
    $display(
        "  boot_done %0b adopting %0b pending %0b fault %0b rail req %0b code %0d ack %0b acked %0d real %0d target %0d floor %0d headroom %0d",
        rail_status.boot_done, rail_status.adopting, vf_pending, reg_fault, rail_req, rail_vcode,
        rail_ack, tb_rail_ack, rail_real, rail_status.target, rail_floor, vf_active.headroom);
    for (int core = 0; core < NUM_CORES; core++) begin
      $display(
          "  core %0d ratio req %0b %0d ack %0b acked %0d real %0d target %0d model %0d | code req %0b %0d ack %0b acked %0d real %0d model %0d | fault %0b timed_out %0b/%0b",
          core, ratio_req[core], ratio[core], ratio_ack[core], tb_ratio_ack[core],
          ratio_real[core], core_status[core].target, model_target(core), core_vreq[core],
          core_vcode[core], core_vack[core], tb_core_ack[core], core_real[core], model_code(core),
          core_fault[core], core_status[core].timed_out, vreg_status[core].timed_out);
    end
  endtask

  // Waits for a quiet sequencer, then compares the plants with the model.
  // Frozen cores keep their state and are left out.
  function automatic logic idle_except(input logic [NUM_CORES-1:0] frozen);
    logic idle;
    idle = !rail_req && !rail_ack;
    for (int core = 0; core < NUM_CORES; core++) begin
      idle &= !ratio_req[core] && !ratio_ack[core];
      if (!frozen[core]) idle &= !core_vreq[core] && !core_vack[core];
    end
    return idle;
  endfunction

  task automatic settle_except(input string what, input logic [NUM_CORES-1:0] frozen);
    int unsigned quiet;
    int unsigned waited;
    int unsigned rail_expected;
    logic        idle;
    quiet  = 0;
    waited = 0;
    while (quiet < SettleQuiet) begin
      if (reg_fault && !rail_hang) clear_fault();
      else if ((core_fault & ~frozen) != '0) clear_core_faults(core_fault & ~frozen);
      else @(negedge clk);
      waited++;
      idle = rail_status.boot_done && !rail_status.adopting && !vf_pending && !reg_fault
          && idle_except(frozen);
      if (idle) quiet++;
      else quiet = 0;
      if (waited > SettleLimit) begin
        fail($sformatf("%s: sequencer never settled", what));
        show_state();
        return;
      end
    end
    rail_expected = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      rail_expected = max_of(rail_expected, model_code(core) + vf_active.headroom);
      if (frozen[core]) begin
        rail_expected = max_of(rail_expected, core_up(core) + vf_active.headroom);
        continue;
      end
      if (ratio_real[core] != model_target(core) || tb_ratio_ack[core] != model_target(core)) begin
        fail($sformatf(
             "%s: core %0d ratio %0d (acked %0d), expected %0d",
             what,
             core,
             ratio_real[core],
             tb_ratio_ack[core],
             model_target(
                 core
             )
             ));
      end
      if (core_real[core] != model_code(core) || tb_core_ack[core] != model_code(core)) begin
        fail($sformatf(
             "%s: core %0d code %0d (acked %0d), expected %0d",
             what,
             core,
             core_real[core],
             tb_core_ack[core],
             model_code(
                 core
             )
             ));
      end
    end
    if (rail_real != rail_expected || tb_rail_ack != rail_expected) begin
      fail($sformatf(
           "%s: rail %0d (acked %0d), expected %0d", what, rail_real, tb_rail_ack, rail_expected));
      show_state();
    end
  endtask

  task automatic settle(input string what);
    settle_except(what, '0);
  endtask

  task automatic do_reset(input int unsigned length);
    rst_n = 1'b0;
    cycles(length);
    vf_shadow = vf_reset_group(1'b1);
    rst_n     = 1'b1;
  endtask

  task automatic wait_adopted(input string what);
    int unsigned waited;
    waited = 0;
    while (vf_pending) begin
      @(negedge clk);
      waited++;
      if (waited > SettleLimit) begin
        fail($sformatf("%s: group never adopted", what));
        return;
      end
    end
  endtask

  task automatic commit_group(input vf_group_t group);
    wait_adopted("previous commit");
    if (!commit_ok(group, vf_active)) $fatal(1, "testbench built a group the commit check refuses");
    vf_shadow = group;
    cycles(2);
    commit_pulse = 1'b1;
    @(negedge clk);
    commit_pulse = 1'b0;
  endtask

  function automatic vf_group_t random_group();
    vf_group_t   group;
    int unsigned code;
    code = pick(60, 130);
    for (int r = 0; r < NumRatios; r++) begin
      code += pick(0, 3);
      group.codes[r] = vcode_t'((code > 255) ? 255 : code);
    end
    group.guard     = vcode_t'(pick(0, 8));
    group.headroom  = vcode_t'(pick(0, 20));
    group.ratio_min = ratio_t'(pick(1, 12));
    group.vmax      = vcode_t'(pick(need_of(group, group.ratio_min) + group.headroom, VmaxReset));
    if (group.vmax > ResyncCoreVcode + group.headroom)
      group.vmax = ResyncCoreVcode + group.headroom;
    return group;
  endfunction

  // A random group that the commit check accepts, and after which the
  // reset group that every test returns to is accepted too
  function automatic vf_group_t random_accepted_group();
    vf_group_t group;
    group = random_group();
    while (!commit_ok(
        group, vf_active
    ) || !commit_ok(
        vf_reset_group(1'b1), group
    )) begin
      group = random_group();
    end
    return group;
  endfunction

  // Waits for a request condition with a bound
  task automatic wait_until(input string what, input int unsigned limit, ref logic flag);
    int unsigned waited;
    waited = 0;
    while (!flag) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("timed out waiting for %s", what));
        show_state();
        return;
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_basic();
    $display("test_basic");
    set_latency(0, 6);
    settle("boot");
    for (int round = 0; round < 8; round++) begin
      random_targets(0, 63);
      settle("basic");
    end
  endtask

  task automatic test_random_latency();
    $display("test_random_latency");
    for (int round = 0; round < 100; round++) begin
      set_latency(pick(0, 3), pick(4, 60));
      random_targets(0, 63);
      if (pick(0, 3) == 0) send_auto(0, 63);
      if (pick(0, 5) == 0) auto_mode = !auto_mode;
      cycles(pick(0, 150));
      if (round % 8 == 7) settle("random latency");
    end
    auto_mode = 1'b0;
    settle("random latency end");
  endtask

  // The rail never acknowledges: safe state, no rail request and no rise
  task automatic test_rail_timeout();
    int unsigned held_code[NUM_CORES];
    $display("test_rail_timeout");
    set_latency(0, 4);
    reg_timeout = 16'd60;
    set_all_targets(20);
    settle("rail fault setup");

    rail_hang    = 1'b1;
    sw_target[0] = 6'd45;
    wait_until("regulator fault", 3000, reg_fault);
    for (int core = 0; core < NUM_CORES; core++) held_code[core] = tb_core_ack[core];

    // Decreases go out, rises wait
    sw_target[NUM_CORES-1] = 6'd12;
    sw_target[0]           = 6'd50;
    cycles(400);
    if (tb_ratio_ack[NUM_CORES-1] != clamp_of(vf_active, 12))
      fail("ratio decrease not taken under REG_FAULT");
    if (tb_core_ack[0] > held_code[0]) fail("core code rose under REG_FAULT");
    if (tb_ratio_ack[0] > 20) fail("ratio rose under REG_FAULT");

    // Late acknowledge while the fault holds, then the clear
    rail_hang = 1'b0;
    cycles(200);
    if (rail_req) fail("rail request outstanding after the late acknowledge");
    cycles(100);
    if (rail_req) fail("rail requested under REG_FAULT after a late acknowledge");
    clear_fault();
    settle("rail fault cleared");
    reg_timeout = 16'h2000;
  endtask

  // A core regulator that never acknowledges freezes its own core only
  task automatic test_core_timeout();
    int unsigned victim;
    int unsigned frozen_code;
    int unsigned frozen_ratio;
    $display("test_core_timeout");
    victim = NUM_CORES - 1;
    set_latency(0, 4);
    vreg_timeout = 16'd50;
    set_all_targets(20);
    settle("core fault setup");

    // A rise that hangs
    vreg_hang[victim] = 1'b1;
    sw_target[victim] = 6'd40;
    for (int waited = 0; waited < 3000 && !core_fault[victim]; waited++) @(negedge clk);
    if (!core_fault[victim]) fail("core regulator timeout never set VREG_FAULT");
    if (!core_vreq[victim]) fail("core regulator request withdrawn after its timeout");
    frozen_ratio = tb_ratio_ack[victim];

    // Other cores carry on, the victim issues no rise
    for (int core = 0; core + 1 < NUM_CORES; core++) sw_target[core] = ratio_t'(pick(10, 60));
    sw_target[victim] = 6'd55;
    cycles(50);
    settle_except("other cores under a core fault", 1 << victim);
    if (tb_ratio_ack[victim] > frozen_ratio) fail("frozen core's ratio rose");

    // A cut on the frozen core is still taken, the rail stays over its code
    sw_target[victim] = 6'd9;
    cycles(300);
    if (tb_ratio_ack[victim] != clamp_of(vf_active, 9))
      fail("frozen core's ratio decrease not taken");
    for (int core = 0; core + 1 < NUM_CORES; core++) sw_target[core] = 6'd8;
    settle_except("others low under a core fault", 1 << victim);

    // Late acknowledge: the core stays frozen until its fault is cleared
    vreg_hang[victim] = 1'b0;
    cycles(200);
    if (vreg_status[victim].timed_out) fail("VREG TIMED_OUT kept after the late acknowledge");
    frozen_code = tb_core_ack[victim];
    if (frozen_code != need_of(vf_active, clamp_of(vf_active, 40))) begin
      fail($sformatf("late core acknowledge not taken for its own request (%0d)", frozen_code));
    end
    cycles(300);
    if (core_vreq[victim]) fail("core code requested under VREG_FAULT");
    clear_core_faults(1 << victim);
    settle("core fault cleared");

    // The acknowledge comes only after the fault is cleared
    vreg_hang[victim] = 1'b1;
    sw_target[victim] = 6'd50;
    for (int waited = 0; waited < 3000 && !core_fault[victim]; waited++) @(negedge clk);
    if (!core_fault[victim]) fail("second core regulator timeout missing");
    clear_core_faults(1 << victim);
    cycles(100);
    vreg_hang[victim] = 1'b0;
    settle("late core acknowledge after the clear");
    if (core_timeouts_seen < 2) fail("core regulator timeouts not seen");
    vreg_timeout = 16'h2000;
  endtask

  // A clock that never acknowledges blocks its core's code decreases. The
  // rail still follows another core down, but only as far as the timed-out
  // core's code plus HEADROOM.
  task automatic test_clock_timeout();
    int unsigned victim;
    int unsigned code_before;
    int unsigned rail_before;
    int unsigned rail_expected;
    $display("test_clock_timeout");
    victim = 0;
    set_latency(0, 4);
    clk_timeout = 16'd40;
    set_all_targets(35);
    sw_target[victim]      = 6'd45;
    sw_target[NUM_CORES-1] = 6'd55;
    settle("clock fault setup");

    clk_hang[victim]  = 1'b1;
    sw_target[victim] = 6'd20;
    for (int waited = 0; waited < 2000 && !core_status[victim].timed_out; waited++) @(negedge clk);
    if (!core_status[victim].timed_out) fail("hung clock never TIMED_OUT");
    code_before            = tb_core_ack[victim];
    rail_before            = tb_rail_ack;
    sw_target[NUM_CORES-1] = 6'd36;
    cycles(400);
    if (tb_core_ack[victim] < code_before) fail("core code lowered while its clock is TIMED_OUT");
    rail_expected = max_of(code_before, need_of(vf_active, clamp_of(vf_active, 36))) +
        vf_active.headroom;
    if (tb_rail_ack < code_before + vf_active.headroom) begin
      fail($sformatf(
           "rail %0d below the timed-out core's code %0d plus HEADROOM", tb_rail_ack, code_before));
    end
    if (tb_rail_ack > rail_before) fail("rail rose on a cut");
    if (tb_rail_ack != rail_expected) begin
      fail($sformatf(
           "rail %0d with a timed-out clock, expected %0d (from %0d)",
           tb_rail_ack,
           rail_expected,
           rail_before
           ));
    end
    clk_hang[victim] = 1'b0;
    settle("late clock acknowledge");
    clk_timeout = 16'h0400;
  endtask

  // A ratio rise that the acknowledged core code covers is not held by a core
  // code rise outstanding on the same core, because only a lower core code
  // request blocks it. The core code is left above the ratio's need by a cut
  // whose clock handshake hangs, then a rise that hangs on the core regulator.
  task automatic test_ratio_rise_beside_code_rise();
    int unsigned victim;
    logic        rose;
    $display("test_ratio_rise_beside_code_rise");
    victim = 0;
    set_latency(0, 4);
    set_all_targets(20);
    sw_target[victim] = 6'd30;
    settle("ratio rise setup");

    // Cut to 20, held in its clock handshake
    clk_hang[victim]  = 1'b1;
    sw_target[victim] = 6'd20;
    for (int waited = 0; waited < 200 && !(ratio_req[victim] && ratio[victim] == 6'd20); waited++) begin
      @(negedge clk);
    end
    if (!(ratio_req[victim] && ratio[victim] == 6'd20)) fail("cut to ratio 20 not requested");

    // Rise to 40, whose core code request hangs
    vreg_hang[victim] = 1'b1;
    sw_target[victim] = 6'd40;
    for (int waited = 0; waited < 400 && !(core_vreq[victim] && core_vcode[victim] > tb_core_ack[victim]);
         waited++) begin
      @(negedge clk);
    end
    if (!(core_vreq[victim] && core_vcode[victim] > tb_core_ack[victim])) begin
      fail("core code rise for ratio 40 not requested");
    end

    // The cut completes with the core code still at the code of ratio 30
    clk_hang[victim] = 1'b0;
    for (int waited = 0; waited < 200 && tb_ratio_ack[victim] != 20; waited++) @(negedge clk);
    if (tb_ratio_ack[victim] != 20) fail("cut to ratio 20 not acknowledged");
    if (tb_core_ack[victim] != need_of(vf_active, 30)) begin
      fail($sformatf("core code %0d after the cut, expected %0d", tb_core_ack[victim],
                     need_of(vf_active, 30)));
    end

    // Ratio 25 is legal at the acknowledged core code and must not wait for
    // the outstanding rise
    sw_target[victim] = 6'd25;
    rose = 1'b0;
    for (int waited = 0; waited < 200 && !rose; waited++) begin
      @(negedge clk);
      rose = ratio_req[victim] && ratio[victim] == 6'd25;
    end
    if (!rose) fail("ratio rise to 25 held behind an outstanding core code rise");
    if (!(core_vreq[victim] && !core_vack[victim])) fail("core code rise no longer outstanding");

    vreg_hang[victim] = 1'b0;
    settle("late core code acknowledge");
  endtask

  // Adoption with a HEADROOM change, and cuts while it runs
  task automatic test_adoption_headroom();
    vf_group_t group;
    $display("test_adoption_headroom");
    for (int round = 0; round < 8; round++) begin
      set_latency(0, 30);
      random_targets(0, 63);
      settle("adoption setup");
      group          = vf_active;
      group.headroom = vcode_t'((round % 2 == 0) ? 14 : 2);
      group.vmax     = VmaxReset;
      if (group.vmax - group.headroom > ResyncCoreVcode)
        group.vmax = ResyncCoreVcode + group.headroom;
      for (int r = 0; r < NumRatios; r++) begin
        group.codes[r] = vcode_t'(min_of(group.codes[r] + (round % 3), 250));
      end
      if (!commit_ok(group, vf_active)) group = random_accepted_group();
      commit_group(group);
      cycles(pick(0, 120));
      random_targets(0, 63);
      wait_adopted("headroom change");
      settle("headroom change");
      if (vf_active.headroom != group.headroom) fail("HEADROOM not adopted");
    end
    commit_group(vf_reset_group(1'b1));
    wait_adopted("reset group");
    settle("reset group");
  endtask

  // An adoption does not wait on a timed-out core regulator, and a late
  // acknowledge during it still belongs to its own request
  task automatic test_adoption_core_fault();
    vf_group_t   group;
    int unsigned victim;
    $display("test_adoption_core_fault");
    victim = 0;
    for (int round = 0; round < 4; round++) begin
      set_latency(0, 6);
      vreg_timeout = 16'd50;
      set_all_targets(20);
      settle("adoption under a core fault, setup");

      vreg_hang[victim] = 1'b1;
      sw_target[victim] = 6'd40;
      for (int waited = 0; waited < 3000 && !core_fault[victim]; waited++) @(negedge clk);
      if (!core_fault[victim]) fail("core regulator timeout never set VREG_FAULT");

      group          = vf_active;
      group.headroom = vcode_t'((round % 2 == 0) ? 12 : 4);
      if (group.vmax - group.headroom > ResyncCoreVcode)
        group.vmax = ResyncCoreVcode + group.headroom;
      if (!commit_ok(group, vf_active))
        $fatal(1, "testbench built a group the commit check refuses");
      commit_group(group);

      // Rounds 2 and 3 let the late acknowledge in while the adoption runs
      if (round >= 2) begin
        cycles(pick(0, 60));
        vreg_hang[victim] = 1'b0;
      end
      wait_adopted("adoption with a timed-out core regulator");
      if (vf_active.headroom != group.headroom) fail("HEADROOM not adopted under a core fault");
      vreg_hang[victim] = 1'b0;
      cycles(100);
      clear_core_faults(1 << victim);
      settle("adoption under a core fault");
    end
    commit_group(vf_reset_group(1'b1));
    wait_adopted("reset group");
    vreg_timeout = 16'h2000;
    settle("reset group after core faults");
  endtask

  task automatic test_random_groups();
    $display("test_random_groups");
    for (int round = 0; round < 10; round++) begin
      set_latency(2, 40);
      random_targets(0, 63);
      cycles(pick(5, 60));
      commit_group(random_accepted_group());
      cycles(pick(0, 100));
      random_targets(0, 63);
      wait_adopted("group during transition");
      settle("group during transition");
    end
    commit_group(vf_reset_group(1'b1));
    wait_adopted("reset group");
    settle("reset group");
  endtask

  // Targets that rise again while a decrease is still outstanding: the ratio
  // waits for a lower core code, and the core code for a lower rail
  task automatic test_rise_during_lower();
    int unsigned waited;
    $display("test_rise_during_lower");
    for (int round = 0; round < 4; round++) begin
      set_latency(0, 4);
      set_all_targets(12);
      sw_target[0] = 6'd40;
      settle("rise during a lower, setup");

      // Slow core regulator on core 0, slow rail for the second pass
      vreg_lat_min[0] = 150;
      vreg_lat_max[0] = 150;
      if (round >= 2) begin
        rail_lat_min = 150;
        rail_lat_max = 150;
      end
      sw_target[0] = 6'd10;
      waited       = 0;
      while (!((round < 2) ? (core_vreq[0] && core_vcode[0] < tb_core_ack[0]) :
               (rail_req && rail_vcode < tb_rail_ack))) begin
        @(negedge clk);
        waited++;
        if (waited > 3000) begin
          fail("decrease never requested");
          show_state();
          break;
        end
      end
      cycles(pick(1, 20));
      sw_target[0] = ratio_t'(pick(20, 36));
      cycles(400);
      set_latency(0, 4);
      settle("rise during a lower");
    end
  endtask

  // Ratio 0 at the limit of the commit check. The reset group needs 100 + 4
  // at ratio 0 and the new group 96 + 4, so under a VMAX of 120 the larger
  // HEADROOM can be at most 120 - 104 = 16.
  task automatic test_adoption_ratio_zero();
    vf_group_t   group;
    vf_group_t   reset_group;
    int unsigned vmax_low;
    int unsigned errors_before;
    int unsigned adopt_cycles;
    longint      checked_before;
    $display("test_adoption_ratio_zero");
    set_latency(0, 4);
    set_all_targets(0);
    settle("ratio 0 adoption setup");
    reset_group = vf_reset_group(1'b1);
    if (vf_active != reset_group) fail("ratio 0 adoption does not start from the reset group");

    // HEADROOM 20 fitted each group alone, but not both at once
    for (int r = 0; r < NumRatios; r++) group.codes[r] = vcode_t'(96 + r);
    group.guard     = 8'd4;
    group.headroom  = 8'd20;
    group.vmax      = 8'd120;
    group.ratio_min = 6'd0;
    if (commit_ok(group, vf_active)) fail("commit check accepts ratio 0 at 104 + 20 under 120");
    group.headroom = 8'd17;
    if (commit_ok(group, vf_active)) fail("commit check accepts ratio 0 at 104 + 17 under 120");
    group.headroom = 8'd16;
    if (!commit_ok(group, vf_active)) fail("commit check refuses ratio 0 at 104 + 16 under 120");

    // Adoption at the limit. The rail starts at 128 for RATIO_MIN 8 and is
    // never lowered while adopting, so only a rise is held to the lower VMAX.
    vmax_low       = min_of(group.vmax, vf_active.vmax);
    errors_before  = errors;
    checked_before = checked_port;
    adopt_cycles   = 0;
    commit_group(group);
    while (vf_pending && adopt_cycles <= SettleLimit) begin
      if (rail_req && rail_vcode > tb_rail_ack && rail_vcode > vmax_low) begin
        fail($sformatf("ratio 0 adoption: rail raised to %0d above VMAX %0d", rail_vcode, vmax_low
             ));
      end
      @(negedge clk);
      adopt_cycles++;
    end
    if (vf_pending) fail("ratio 0 adoption: group never adopted");
    if (vf_active != group) fail("ratio 0 adoption: active group is not the committed one");
    settle("ratio 0 adoption");
    if ((rail_req && rail_vcode > vmax_low) || tb_rail_ack > vmax_low || rail_real > vmax_low) begin
      fail($sformatf(
           "ratio 0 adoption: rail request %0d acked %0d real %0d above VMAX %0d",
           rail_vcode,
           tb_rail_ack,
           rail_real,
           vmax_low
           ));
    end
    if (checked_port - checked_before < longint'(adopt_cycles)) begin
      fail("ratio 0 adoption: invariant not checked in every cycle of the adoption");
    end
    if (errors != errors_before) fail("ratio 0 adoption: invariant or rules broken");

    // Under the new group, then back to the reset group
    random_targets(0, 63);
    settle("ratio 0 group, random targets");
    set_all_targets(0);
    settle("ratio 0 group at ratio 0");
    commit_group(reset_group);
    wait_adopted("reset group after the ratio 0 adoption");
    if (vf_active != reset_group) fail("reset group not adopted after the ratio 0 group");
    settle("reset group after the ratio 0 adoption");
  endtask

  // A reset in mid-transition, with the plants carrying on
  task automatic test_reset_mid_transition();
    $display("test_reset_mid_transition");
    for (int round = 0; round < 8; round++) begin
      set_latency(5, 100);
      random_targets(0, 63);
      cycles(pick(10, 200));
      random_targets(0, 63);
      cycles(pick(0, 50));
      do_reset(pick(1, 8));
      random_targets(0, 63);
      settle("reset mid transition");
    end
  endtask

  // A committed group with a small HEADROOM, a core at its top code, then a
  // reset: the resynchronization keeps every plant legal under that group
  task automatic test_resync_top();
    vf_group_t group;
    $display("test_resync_top");
    set_latency(0, 10);
    group          = vf_active;
    group.headroom = 8'd2;
    group.vmax     = 8'd234;
    for (int r = 0; r < NumRatios; r++) group.codes[r] = vcode_t'(min_of(100 + 2 * r, 228));
    commit_group(group);
    wait_adopted("small headroom");
    set_all_targets(63);
    settle("top before reset");
    do_reset(3);
    set_all_targets(20);
    settle("after reset at the top");
  endtask

  task automatic test_random_soak(input int unsigned rounds);
    int unsigned victim;
    $display("test_random_soak");
    for (int round = 0; round < rounds; round++) begin
      set_latency(pick(0, 4), pick(4, 80));
      random_targets(0, 63);
      case (pick(
          0, 11
      ))
        0:       send_auto(0, 63);
        1:       auto_mode = !auto_mode;
        2:       if (!vf_pending) commit_group(random_accepted_group());
        3: begin
          reg_timeout = 16'(pick(20, 200));
          rail_hang   = 1'b1;
          cycles(pick(0, 400));
          if (reg_fault) clear_fault();
          cycles(pick(0, 50));
          rail_hang = 1'b0;
          if (reg_fault) clear_fault();
        end
        4: begin
          clk_timeout                    = 16'(pick(10, 100));
          clk_hang[pick(0, NUM_CORES-1)] = 1'b1;
          cycles(pick(50, 300));
          for (int core = 0; core < NUM_CORES; core++) clk_hang[core] = 1'b0;
        end
        5: begin
          vreg_timeout      = 16'(pick(10, 100));
          victim            = pick(0, NUM_CORES - 1);
          vreg_hang[victim] = 1'b1;
          cycles(pick(50, 300));
          random_targets(0, 63);
          cycles(pick(0, 200));
          vreg_hang[victim] = 1'b0;
          cycles(pick(0, 100));
          clear_core_faults(core_fault);
        end
        6:       do_reset(pick(1, 5));
        default: ;
      endcase
      cycles(pick(0, 120));
      if (reg_fault && !rail_hang) clear_fault();
      if (round % 10 == 9) settle("soak");
    end
    auto_mode    = 1'b0;
    reg_timeout  = 16'h2000;
    clk_timeout  = 16'h0400;
    vreg_timeout = 16'h2000;
    wait_adopted("soak end");
    commit_group(vf_reset_group(1'b1));
    wait_adopted("soak reset group");
    settle("soak end");
  endtask

  // Counts so far, and a failure for any error
  task automatic report(input string what);
    int unsigned plant_errors;
    plant_errors = rail_errors;
    for (int core = 0; core < NUM_CORES; core++) begin
      plant_errors += clk_errors[core] + vreg_errors[core];
    end
    $display(
        "tb_dvfs_rails NUM_CORES=%0d seed=%0d, %s: invariant checked on the ports in %0d cycles, on the plants in %0d, rail floor in %0d",
        NUM_CORES, seed, what, checked_port, checked_plant, checked_floor);
    $display(
        "  %0d ratio, %0d core code and %0d rail requests, %0d adoptions, %0d boots, timeouts %0d clock %0d core %0d rail",
        ratio_requests, core_requests, rail_requests, adoptions, boots, clk_timeouts_seen,
        core_timeouts_seen, reg_timeouts_seen);
    if (errors + plant_errors != 0) begin
      $fatal(1, "tb_dvfs_rails: FAIL with %0d errors", errors + plant_errors);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int unsigned seed_arg;
    if (!$value$plusargs("seed=%d", seed_arg)) seed_arg = 32'd31337 + NUM_CORES;
    seed               = seed_arg;
    random_state       = (seed_arg == 0) ? 32'h1 : seed_arg;
    errors             = 0;
    checked_port       = 0;
    checked_plant      = 0;
    checked_floor      = 0;
    run_cycles         = 0;
    ratio_requests     = 0;
    core_requests      = 0;
    rail_requests      = 0;
    adoptions          = 0;
    boots              = 0;
    core_timeouts_seen = 0;
    clk_timeouts_seen  = 0;
    reg_timeouts_seen  = 0;
    floor_model_q      = 0;
    pre_reset_group    = vf_reset_group(1'b1);
    for (int core = 0; core < NUM_CORES; core++) begin
      clk_hang[core]  = 1'b0;
      vreg_hang[core] = 1'b0;
    end
    reset_tracking();
    store_previous();

    rst_n             = 1'b0;
    boundary_period   = DefaultPeriod;
    auto_mode         = 1'b0;
    reg_timeout       = 16'h2000;
    clk_timeout       = 16'h0400;
    vreg_timeout      = 16'h2000;
    vf_shadow         = vf_reset_group(1'b1);
    commit_pulse      = 1'b0;
    fault_clear_pulse = 1'b0;
    core_fault_clear  = '0;
    auto_valid        = 1'b0;
    auto_target       = '0;
    rail_hang         = 1'b0;
    set_latency(0, 4);
    set_all_targets(BootRatio);
    cycles(4);
    rst_n = 1'b1;

    test_basic();
    test_random_latency();
    test_rail_timeout();
    test_core_timeout();
    test_clock_timeout();
    test_ratio_rise_beside_code_rise();
    test_adoption_headroom();
    test_adoption_core_fault();
    test_random_groups();
    test_rise_during_lower();
    test_reset_mid_transition();
    test_resync_top();
    test_adoption_ratio_zero();
    test_random_soak(SoakRounds);
    report("all tests");
    $display("tb_dvfs_rails: PASS");
    $finish;
  end

endmodule
