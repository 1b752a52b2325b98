// ============================================================================
// tb_dvfs_seq.sv : unit testbench of the DVFS sequencer
// ============================================================================

// The model computes in int, and the checker keeps its own state with
// blocking assignments in clocked processes
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off BLKSEQ */
module tb_dvfs_seq #(
    parameter int unsigned NUM_CORES = 4
);
  import mvp_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned BootHandshakes = 2;
  localparam int unsigned SettleQuiet = 48;
  localparam int unsigned SettleLimit = 40000;
  localparam int unsigned StableCycles = 16;
  localparam int unsigned CutLatency = 16;
  // A new target reaches the ratio rules two cycles after it is written, and
  // a request they issue is on the port one cycle after the decision
  localparam int unsigned RaiseLatency = 3;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned DefaultPeriod = 97;
  localparam int unsigned PreResetLateAck = 200;
  localparam longint MaxRunCycles = 5_000_000;
  localparam int unsigned SoakRounds = 400;
  // Cycles without a decision after ADOPTING changes
  localparam int unsigned AdoptPause = 11;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                        clk;
  logic                        rst_n;
  logic                        boundary;
  logic                        auto_mode;
  logic                        cfg_written;
  logic        [         15:0] reg_timeout;
  logic        [         15:0] clk_timeout;
  logic                        reg_fault;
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
  logic                        reg_timeout_pulse;
  logic                        clk_timeout_pulse;
  rail_dvfs_t                  rail_status;
  core_dvfs_t  [NUM_CORES-1:0] core_status;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Release 1.0 structure: the core regulator ports stay unused
  vcode_t     [NUM_CORES-1:0] core_vcode_unused;
  logic       [NUM_CORES-1:0] core_vreq_unused;
  logic       [NUM_CORES-1:0] core_timeout_unused;
  core_vreg_t [NUM_CORES-1:0] core_vreg_unused;
  vcode_t                     rail_floor;

  mvp_dvfs_seq #(
      .NUM_CORES   (NUM_CORES),
      .CORE_RAIL_EN(1'b0)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .boundary_i         (boundary),
      .auto_mode_i        (auto_mode),
      .cfg_written_i      (cfg_written),
      .reg_timeout_i      (reg_timeout),
      .clk_timeout_i      (clk_timeout),
      .core_timeout_i     (16'd0),
      .reg_fault_i        (reg_fault),
      .core_fault_i       ('0),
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
      .core_vcode_o       (core_vcode_unused),
      .core_vreq_o        (core_vreq_unused),
      .core_vack_i        ('0),
      .reg_timeout_o      (reg_timeout_pulse),
      .clk_timeout_o      (clk_timeout_pulse),
      .core_timeout_o     (core_timeout_unused),
      .rail_status_o      (rail_status),
      .core_status_o      (core_status),
      .core_vreg_status_o (core_vreg_unused),
      .rail_floor_o       (rail_floor)
  );

  // ==========================================================================
  // Regulator and clock generators
  // ==========================================================================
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
  logic        [31:0] seed;

  tb_dvfs_responder #(
      .WIDTH   (VcodeW),
      .EARLY_UP(1'b0),
      .POWER_ON(BootVcode)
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

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_clock_gen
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
  end

  // ==========================================================================
  // Register file stand-in
  // ==========================================================================
  // Software side: written only by the test process, at the falling edge
  logic        commit_pulse;
  logic        fault_clear_pulse;
  int unsigned boundary_period;
  int unsigned boundary_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vf_active      <= vf_reset_group();
      vf_pending     <= 1'b0;
      reg_fault      <= 1'b0;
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
      boundary_count <= (boundary_count + 1 >= boundary_period) ? 0 : boundary_count + 1;
    end
  end

  assign boundary = (boundary_count == 0);

  // The write strobe is high in every cycle that shows a new CORE_REQ or CTRL
  // value, and in some others, as writes of an unchanged value are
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
  // Reference model of the specification
  // ==========================================================================
  function automatic int unsigned need_of(input vf_group_t group, input int unsigned r);
    /* verilator no_inline_task */
    return int'(group.codes[r]) + int'(group.guard);
  endfunction

  function automatic int unsigned rmax_of(input vf_group_t group);
    /* verilator no_inline_task */
    int unsigned top;
    top = 0;
    for (int r = 0; r < NumRatios; r++) begin
      if (need_of(group, r) > group.vmax) break;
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

  function automatic int unsigned pair_need(input vf_group_t old_group, input vf_group_t new_group,
                                            input int unsigned r);
    /* verilator no_inline_task */
    int unsigned old_need;
    int unsigned new_need;
    old_need = need_of(old_group, r);
    new_need = need_of(new_group, r);
    return (old_need > new_need) ? old_need : new_need;
  endfunction

  // Highest ratio at or below the acknowledged one whose need fits both caps
  function automatic int unsigned cap_of(input vf_group_t old_group, input vf_group_t new_group,
                                         input int unsigned ack);
    /* verilator no_inline_task */
    int unsigned vmin;
    vmin = (old_group.vmax < new_group.vmax) ? old_group.vmax : new_group.vmax;
    for (int r = int'(ack); r >= 0; r--) begin
      if (pair_need(old_group, new_group, r) <= vmin) return r;
    end
    return 0;
  endfunction

  // The register file refuses a group under which no ratio fits both tables
  // at the lower VMAX
  function automatic logic pair_valid(input vf_group_t old_group, input vf_group_t new_group);
    /* verilator no_inline_task */
    int unsigned vmin;
    vmin = (old_group.vmax < new_group.vmax) ? old_group.vmax : new_group.vmax;
    return pair_need(old_group, new_group, 0) <= vmin;
  endfunction

  // Clock timeouts are counted in ticks of P cycles: 1 below 128 cycles,
  // otherwise the power of two with 64 P <= CLK_TIMEOUT < 128 P
  function automatic int unsigned tick_period(input int unsigned timeout);
    /* verilator no_inline_task */
    int unsigned period;
    period = 1;
    while (64 * period * 2 <= timeout) period = period * 2;
    return period;
  endfunction

  // Latest cycle count up at which a clock timeout is seen
  function automatic int unsigned clk_deadline(input int unsigned timeout);
    /* verilator no_inline_task */
    return timeout + 2 * tick_period(timeout) - 2;
  endfunction

  function automatic logic group_valid(input vf_group_t group);
    /* verilator no_inline_task */
    for (int r = 0; r + 1 < NumRatios; r++) begin
      if (group.codes[r+1] < group.codes[r]) return 1'b0;
    end
    return need_of(group, group.ratio_min) <= group.vmax;
  endfunction

  function automatic vf_group_t linear_group(input int unsigned base, input int unsigned step,
                                             input int unsigned guard, input int unsigned vmax,
                                             input int unsigned ratio_min);
    /* verilator no_inline_task */
    vf_group_t group;
    for (int r = 0; r < NumRatios; r++) begin
      group.codes[r] = vcode_t'((base + step * r > 255) ? 255 : base + step * r);
    end
    group.guard     = vcode_t'(guard);
    group.vmax      = vcode_t'(vmax);
    group.ratio_min = ratio_t'(ratio_min);
    return group;
  endfunction

  // Allocator targets as the sequencer should hold them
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

  function automatic int unsigned model_rail();
    int unsigned top;
    top = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (need_of(vf_active, model_target(core)) > top)
        top = need_of(vf_active, model_target(core));
    end
    return top;
  endfunction

  // ==========================================================================
  // Checker
  // ==========================================================================
  int unsigned errors;
  longint      checked_real;
  longint      checked_port;
  longint      ratio_requests;
  longint      rail_requests;
  int unsigned adoptions;
  int unsigned held_at_boundary;
  int unsigned boots;
  int unsigned clk_timeouts_seen;
  int unsigned rail_lowers;
  int unsigned race_lowers;
  int unsigned reg_timeouts_seen;

  // Tracked from the ports
  int unsigned tb_ack               [NUM_CORES];
  int unsigned tb_rail_ack;
  logic        tb_timed_out         [NUM_CORES];
  int unsigned clk_wait             [NUM_CORES];
  logic        tb_rail_reported;
  int unsigned rail_wait;
  logic        clk_unchecked        [NUM_CORES];
  int unsigned last_clk_timeout;
  int unsigned clk_late_max;
  logic        expect_reg_pulse;
  int unsigned boot_handshakes      [NUM_CORES];
  int unsigned rail_boot_handshakes;
  int unsigned rail_safe_handshakes;
  logic        seen_all_low;
  logic        adopting_model;
  int unsigned adopt_cap            [NUM_CORES];
  vf_group_t   adopt_old;
  vf_group_t   adopt_new;
  logic        armed;
  logic        arm_keep;
  int unsigned stable_count;
  int unsigned last_cap_top;
  int unsigned last_adopt_rail;

  // Previous cycle, the cycle in which a new request was decided
  logic        prev_req             [NUM_CORES];
  int unsigned prev_target          [NUM_CORES];
  int unsigned prev2_target         [NUM_CORES];
  int unsigned prev_rail_target;
  int unsigned prev_ratio           [NUM_CORES];
  int unsigned prev_ack             [NUM_CORES];
  logic        prev_ack_in          [NUM_CORES];
  logic        prev_timed_out       [NUM_CORES];
  int unsigned prev_boot_hs         [NUM_CORES];
  logic        prev_rail_req;
  logic        prev_rail_ack_in;
  int unsigned prev_rail_safe_hs;
  int unsigned prev_rail_code;
  int unsigned prev_rail_ack;
  logic        prev_fault;
  logic        prev_adopting;
  int unsigned adopt_age;
  int unsigned prev_adopt_age;
  logic        last_adopting;
  logic        prev_boot_done;
  logic        prev_seen_all_low;
  vf_group_t   prev_active;
  logic        prev_auto_mode;
  ratio_t      prev_sw              [NUM_CORES];
  ratio_t      prev_auto            [NUM_CORES];

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "tb_dvfs_seq: too many errors");
    end
  endtask

  task automatic reset_tracking();
    for (int core = 0; core < NUM_CORES; core++) begin
      tb_ack[core]          = BootRatio;
      tb_timed_out[core]    = 1'b0;
      clk_wait[core]        = 0;
      clk_unchecked[core]   = 1'b0;
      boot_handshakes[core] = 0;
      prev_target[core]     = BootRatio;
      prev2_target[core]    = BootRatio;
      prev_req[core]        = 1'b0;
      prev_ratio[core]      = BootRatio;
      prev_ack[core]        = BootRatio;
      prev_ack_in[core]     = 1'b0;
      prev_timed_out[core]  = 1'b0;
      prev_boot_hs[core]    = 0;
    end
    tb_rail_ack          = BootVcode;
    tb_rail_reported     = 1'b0;
    rail_wait            = 0;
    expect_reg_pulse     = 1'b0;
    rail_boot_handshakes = 0;
    prev_rail_target     = BootVcode;
    rail_safe_handshakes = 0;
    prev_rail_ack_in     = 1'b0;
    prev_rail_safe_hs    = 0;
    seen_all_low         = 1'b0;
    adopting_model       = 1'b0;
    stable_count         = 0;
    prev_rail_req        = 1'b0;
    prev_rail_code       = BootVcode;
    prev_rail_ack        = BootVcode;
    prev_fault           = 1'b0;
    prev_adopting        = 1'b0;
    adopt_age            = AdoptPause;
    prev_adopt_age       = AdoptPause;
    last_adopting        = 1'b0;
    prev_boot_done       = 1'b0;
    prev_seen_all_low    = 1'b0;
  endtask

  // Frequency and voltage invariant on the plant, and on the ports
  task automatic check_invariant();
    int unsigned frequency;
    int unsigned voltage;
    if (armed) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (need_of(vf_active, ratio_real[core]) > rail_real) begin
          fail($sformatf(
               "plant: core %0d at ratio %0d needs %0d, rail at %0d",
               core,
               ratio_real[core],
               need_of(
                   vf_active, ratio_real[core]
               ),
               rail_real
               ));
        end
      end
      checked_real++;
    end
    if (rst_n && rail_status.boot_done) begin
      voltage = tb_rail_ack;
      if (rail_req && (rail_vcode < voltage)) voltage = rail_vcode;
      for (int core = 0; core < NUM_CORES; core++) begin
        frequency = tb_ack[core];
        if (ratio_req[core] && (ratio[core] > frequency)) frequency = ratio[core];
        if (need_of(vf_active, frequency) > voltage) begin
          fail($sformatf(
               "ports: core %0d frequency %0d needs %0d, rail voltage %0d",
               core,
               frequency,
               need_of(
                   vf_active, frequency
               ),
               voltage
               ));
        end
      end
      checked_port++;
    end
  endtask

  // Rules 1 to 3, boot order, faults and adoption, at every new request
  task automatic check_requests();
    int unsigned code;
    logic        paused;
    paused = prev_boot_done && (prev_adopt_age < AdoptPause);
    if (paused && ((ratio_req & ~prev_req_bits()) != '0 || (rail_req && !prev_rail_req))) begin
      fail($sformatf("request decided %0d cycles after ADOPTING changed", prev_adopt_age));
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      // The rules read a target one cycle after TARGET shows it
      if (ratio_req[core] && !prev_req[core] && prev_boot_done &&
          (ratio[core] != prev2_target[core])) begin
        fail($sformatf(
             "core %0d requested %0d, target two cycles before %0d",
             core,
             ratio[core],
             prev2_target[core]
             ));
      end
      if (ratio_req[core] && !prev_req[core]) begin
        ratio_requests++;
        if (!prev_boot_done) begin
          if (ratio[core] != BootRatio)
            fail($sformatf("core %0d boot request %0d", core, ratio[core]));
          if (!prev_seen_all_low) fail($sformatf("core %0d requested before every ack fell", core));
          if ((prev_rail_safe_hs < BootHandshakes) || prev_rail_req || prev_rail_ack_in) begin
            fail($sformatf("core %0d requested before the rail was made safe", core));
          end
        end else if (ratio[core] == prev_ack[core]) begin
          fail($sformatf("core %0d requested its acknowledged ratio %0d", core, ratio[core]));
        end else if (ratio[core] > prev_ack[core]) begin
          if (prev_fault) fail($sformatf("core %0d ratio rise under REG_FAULT", core));
          if (prev_adopting) fail($sformatf("core %0d ratio rise while adopting", core));
          if (need_of(prev_active, ratio[core]) > prev_rail_ack) begin
            fail($sformatf(
                 "core %0d rise to %0d needs %0d above acked rail %0d",
                 core,
                 ratio[core],
                 need_of(
                     prev_active, ratio[core]
                 ),
                 prev_rail_ack
                 ));
          end
          if (prev_rail_req && (prev_rail_code < prev_rail_ack)) begin
            fail($sformatf("core %0d rise with a lower rail request outstanding", core));
          end
        end
      end
    end

    if (rail_req && !prev_rail_req) begin
      rail_requests++;
      code = rail_vcode;
      if (prev_boot_done && (code != prev_rail_target)) begin
        fail($sformatf("rail requested at %0d, rail target %0d", code, prev_rail_target));
      end
      if (prev_fault) fail("rail request under REG_FAULT");
      if (!prev_boot_done && (prev_rail_safe_hs < BootHandshakes)) begin
        if (code != VmaxReset) fail($sformatf("rail safe request %0d", code));
        if (!prev_seen_all_low) fail("rail requested before every ack fell");
        for (int core = 0; core < NUM_CORES; core++) begin
          if ((prev_boot_hs[core] != 0) || prev_req[core]) begin
            fail($sformatf("core %0d moved before the rail was made safe", core));
          end
        end
      end else if (!prev_boot_done) begin
        if (code != BootVcode) fail($sformatf("rail boot request %0d", code));
        for (int core = 0; core < NUM_CORES; core++) begin
          if ((prev_boot_hs[core] < BootHandshakes) || prev_req[core] || prev_ack_in[core]) begin
            fail($sformatf("rail requested before core %0d resynchronized", core));
          end
        end
      end else if (code == prev_rail_ack) begin
        fail($sformatf("rail requested at its acknowledged code %0d", code));
      end else if (code < prev_rail_ack) begin
        rail_lowers++;
        // Decided in a cycle in which some target had just risen
        for (int core = 0; core < NUM_CORES; core++) begin
          if (prev_target[core] > prev2_target[core]) begin
            race_lowers++;
            break;
          end
        end
        if (prev_adopting) fail("rail lowered while adopting");
        for (int core = 0; core < NUM_CORES; core++) begin
          if (prev_timed_out[core]) fail($sformatf("rail lowered while core %0d TIMED_OUT", core));
          // The rules' target is TARGET of the cycle before the decision
          if (need_of(prev_active, prev2_target[core]) > code) begin
            fail($sformatf(
                 "rail lowered to %0d under core %0d target %0d", code, core, prev2_target[core]));
          end
          if ((need_of(
                  prev_active, prev_ack[core]
              ) > code) || (need_of(
                  prev_active, prev_ratio[core]
              ) > code)) begin
            fail($sformatf(
                 "rail lowered to %0d under core %0d (ack %0d, req %0d)",
                 code,
                 core,
                 prev_ack[core],
                 prev_ratio[core]
                 ));
          end
        end
      end
    end
  endtask

  function automatic logic [NUM_CORES-1:0] prev_req_bits();
    logic [NUM_CORES-1:0] bits;
    for (int core = 0; core < NUM_CORES; core++) bits[core] = prev_req[core];
    return bits;
  endfunction

  // Status fields that follow from the handshakes seen at the ports
  task automatic check_status();
    logic        new_timeout;
    int unsigned timeout;
    // CLK_TIMEOUT as the sequencer saw it in the cycle of the decision
    timeout     = last_clk_timeout;
    new_timeout = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      // A clock timeout is seen no earlier than CLK_TIMEOUT cycles up and no
      // later than its deadline. A request during which CLK_TIMEOUT changed,
      // or whose lateness was reported, is not checked again.
      if (core_status[core].timed_out && !tb_timed_out[core]) begin
        if (!ratio_req[core]) begin
          fail($sformatf("core %0d TIMED_OUT without a request", core));
        end else if (!clk_unchecked[core] && ((timeout == 0) || (clk_wait[core] < timeout) ||
                                              (clk_wait[core] > clk_deadline(
                timeout
            )))) begin
          fail($sformatf(
               "core %0d TIMED_OUT after %0d cycles, CLK_TIMEOUT %0d allows %0d to %0d",
               core,
               clk_wait[core],
               timeout,
               timeout,
               clk_deadline(
                   timeout
               )
               ));
        end
        if (!clk_unchecked[core] && (clk_wait[core] > timeout + clk_late_max)) begin
          clk_late_max = clk_wait[core] - timeout;
        end
        tb_timed_out[core] = 1'b1;
        new_timeout        = 1'b1;
        clk_timeouts_seen++;
      end else if (ratio_req[core] && !tb_timed_out[core] && !clk_unchecked[core] &&
                   (timeout != 0) && (clk_wait[core] >= clk_deadline(
              timeout
          ))) begin
        fail($sformatf(
             "core %0d not TIMED_OUT after %0d cycles, CLK_TIMEOUT %0d",
             core,
             clk_wait[core],
             timeout
             ));
        clk_unchecked[core] = 1'b1;
      end
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      if ((core_status[core].ack != tb_ack[core]) || (core_status[core].req != ratio[core]) ||
          (core_status[core].pending != ratio_req[core]) ||
          (core_status[core].timed_out != tb_timed_out[core])) begin
        fail($sformatf(
             "core %0d status ack %0d req %0d pending %0b timed_out %0b, expected %0d %0d %0b %0b",
             core,
             core_status[core].ack,
             core_status[core].req,
             core_status[core].pending,
             core_status[core].timed_out,
             tb_ack[core],
             ratio[core],
             ratio_req[core],
             tb_timed_out[core]
             ));
      end
    end
    if ((rail_status.ack != tb_rail_ack) || (rail_status.req != rail_vcode) ||
        (rail_status.pending != rail_req) || (rail_status.adopting != adopting_model)) begin
      fail($sformatf(
           "rail status ack %0d req %0d pending %0b adopting %0b, expected %0d %0d %0b %0b",
           rail_status.ack,
           rail_status.req,
           rail_status.pending,
           rail_status.adopting,
           tb_rail_ack,
           rail_vcode,
           rail_req,
           adopting_model
           ));
    end
    if (clk_timeout_pulse != new_timeout) fail("clock timeout pulse mismatch");
    if (reg_timeout_pulse != expect_reg_pulse) fail("regulator timeout pulse mismatch");

    // Targets once the inputs have been still for a while
    if (rail_status.boot_done && !adopting_model && (stable_count >= StableCycles)) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (core_status[core].target != model_target(core)) begin
          fail($sformatf(
               "core %0d target %0d, expected %0d",
               core,
               core_status[core].target,
               model_target(
                   core
               )
               ));
        end
      end
      if (rail_status.target != model_rail()) begin
        fail($sformatf("rail target %0d, expected %0d", rail_status.target, model_rail()));
      end
    end
  endtask

  task automatic check_boot();
    if (prev_boot_done && !rail_status.boot_done) fail("BOOT_DONE fell outside reset");
    if (rail_status.boot_done && !prev_boot_done) begin
      boots++;
      if ((rail_safe_handshakes < BootHandshakes) || (rail_boot_handshakes < BootHandshakes)) begin
        fail("BOOT_DONE before two rail handshakes in each rail step");
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        if (boot_handshakes[core] < BootHandshakes) begin
          fail($sformatf("BOOT_DONE before two handshakes on core %0d", core));
        end
        if ((ratio_real[core] != BootRatio) || (tb_ack[core] != BootRatio)) begin
          fail($sformatf(
               "core %0d at %0d (acked %0d) at BOOT_DONE", core, ratio_real[core], tb_ack[core]));
        end
      end
      if ((rail_real != BootVcode) || (tb_rail_ack != BootVcode)) begin
        fail($sformatf("rail at %0d (acked %0d) at BOOT_DONE", rail_real, tb_rail_ack));
      end
      armed = 1'b1;
    end
  endtask

  // An adoption starts with every handshake quiet, its request low now and
  // its acknowledge low in the cycle before
  task automatic check_adoption();
    logic        all_quiet;
    logic        all_idle;
    int unsigned rail_cover;
    all_quiet = !rail_req && !prev_rail_ack_in;
    all_idle  = !rail_req && !rail_ack;
    for (int core = 0; core < NUM_CORES; core++) begin
      all_quiet &= !ratio_req[core] && !prev_ack_in[core];
      all_idle &= !ratio_req[core] && !ratio_ack[core];
    end

    // Adoption held only by an acknowledge that falls in the boundary cycle
    if (boundary && vf_pending && rail_status.boot_done && !adopting_model && !vf_adopt &&
        all_idle && !all_quiet) begin
      held_at_boundary++;
    end

    if (vf_adopt) begin
      if (!adopting_model) fail("vf_adopt outside adoption");
      rail_cover = 0;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (pair_need(adopt_old, adopt_new, adopt_cap[core]) > rail_cover) begin
          rail_cover = pair_need(adopt_old, adopt_new, adopt_cap[core]);
        end
        if (tb_ack[core] > adopt_cap[core]) begin
          fail($sformatf(
               "adopted with core %0d at %0d above its cap %0d", core, tb_ack[core], adopt_cap[core]
               ));
        end
        if (ratio_req[core]) fail($sformatf("adopted with core %0d handshake outstanding", core));
      end
      if (tb_rail_ack < rail_cover)
        fail($sformatf("adopted with rail %0d under need %0d", tb_rail_ack, rail_cover));
      if (rail_req) fail("adopted with rail handshake outstanding");
      last_cap_top = 0;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (adopt_cap[core] > last_cap_top) last_cap_top = adopt_cap[core];
      end
      last_adopt_rail = tb_rail_ack;
      adopting_model  = 1'b0;
      adoptions++;
    end else if (boundary && vf_pending && rail_status.boot_done && !adopting_model && all_quiet) begin
      adopting_model = 1'b1;
      adopt_old      = vf_active;
      adopt_new      = vf_shadow;
      for (int core = 0; core < NUM_CORES; core++) begin
        adopt_cap[core] = cap_of(vf_active, vf_shadow, tb_ack[core]);
      end
    end
  endtask

  // Acknowledges and timeouts, for the next cycle's checks
  task automatic update_tracking();
    expect_reg_pulse = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (ratio_req[core] && (clk_timeout != last_clk_timeout)) clk_unchecked[core] = 1'b1;
      if (ratio_req[core] && ratio_ack[core]) begin
        tb_ack[core]        = ratio[core];
        tb_timed_out[core]  = 1'b0;
        clk_wait[core]      = 0;
        clk_unchecked[core] = 1'b0;
        if (!rail_status.boot_done) boot_handshakes[core]++;
      end else if (ratio_req[core]) begin
        clk_wait[core]++;
      end else begin
        clk_wait[core]      = 0;
        clk_unchecked[core] = 1'b0;
      end
    end
    last_clk_timeout = clk_timeout;

    if (rail_req && rail_ack) begin
      tb_rail_ack = rail_vcode;
      rail_wait   = 0;
      if (!rail_status.boot_done) begin
        if (rail_vcode == VmaxReset) rail_safe_handshakes++;
        else rail_boot_handshakes++;
      end
    end else if (rail_req) begin
      rail_wait++;
      if ((reg_timeout != 0) && (rail_wait >= reg_timeout) && !tb_rail_reported) begin
        tb_rail_reported = 1'b1;
        expect_reg_pulse = 1'b1;
        reg_timeouts_seen++;
      end
    end else begin
      rail_wait        = 0;
      tb_rail_reported = 1'b0;
    end
  endtask

  // Inputs that set the targets, compared with the previous cycle
  task automatic update_stability();
    logic same;
    same = (auto_mode == prev_auto_mode) && (vf_active == prev_active) && !adopting_model;
    for (int core = 0; core < NUM_CORES; core++) begin
      same &= (sw_target[core] == prev_sw[core]) && (tb_auto[core] == prev_auto[core]);
      prev_sw[core]   = sw_target[core];
      prev_auto[core] = tb_auto[core];
    end
    stable_count   = same ? stable_count + 1 : 0;
    prev_auto_mode = auto_mode;
  endtask

  task automatic store_previous();
    logic all_low;
    all_low = !rail_ack;
    for (int core = 0; core < NUM_CORES; core++) begin
      all_low &= !ratio_ack[core];
      prev_req[core]       = ratio_req[core];
      prev2_target[core]   = prev_target[core];
      prev_target[core]    = core_status[core].target;
      prev_ratio[core]     = ratio[core];
      prev_ack[core]       = tb_ack[core];
      prev_ack_in[core]    = ratio_ack[core];
      prev_timed_out[core] = tb_timed_out[core];
      prev_boot_hs[core]   = boot_handshakes[core];
    end
    seen_all_low      = seen_all_low || all_low;
    prev_seen_all_low = seen_all_low;
    prev_rail_req     = rail_req;
    prev_rail_ack_in  = rail_ack;
    prev_rail_safe_hs = rail_safe_handshakes;
    prev_rail_code    = rail_vcode;
    prev_rail_target  = rail_status.target;
    prev_rail_ack     = tb_rail_ack;
    prev_fault        = reg_fault;
    prev_adopting     = adopting_model;
    adopt_age         = (rail_status.adopting != last_adopting) ? 0 : adopt_age + 1;
    last_adopting     = rail_status.adopting;
    prev_adopt_age    = adopt_age;
    prev_boot_done    = rail_status.boot_done;
    prev_active       = vf_active;
    // Under the reset table the rail never passes the reset VMAX, at which
    // every ratio is legal, so the plant stays legal through a reset
    arm_keep          = armed && (vf_active == vf_reset_group()) && !vf_adopt;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (ratio_req != '0 || rail_req || (ratio != {NUM_CORES{BootRatio}}) ||
          (rail_vcode != BootVcode) || vf_adopt || reg_timeout_pulse || clk_timeout_pulse) begin
        fail("outputs not at their reset values in reset");
      end
      armed = armed && arm_keep;
      check_invariant();
      reset_tracking();
    end else begin
      update_stability();
      check_status();
      check_requests();
      check_invariant();
      check_boot();
      check_adoption();
      // Decisions of this cycle saw the tracked state before this edge
      store_previous();
      update_tracking();
    end
  end

  // Without per-core rails the core regulator outputs stay at zero
  always @(posedge clk) begin
    if (core_vcode_unused != '0 || core_vreq_unused != '0 || core_timeout_unused != '0 ||
        core_vreg_unused != '0) begin
      fail("core regulator outputs not held at zero without per-core rails");
    end
  end

  // Rail floor without per-core rails: the need of RATIO_MIN, and the
  // acknowledged rail while REG_FAULT holds it, compared once it has held
  int unsigned floor_model;
  int unsigned floor_last;
  int unsigned floor_stable;
  longint      checked_floor;

  always @(posedge clk) begin
    if (!rst_n || !rail_status.boot_done) begin
      floor_stable = 0;
    end else begin
      floor_model = need_of(vf_active, vf_active.ratio_min);
      if (reg_fault && tb_rail_ack > floor_model) floor_model = tb_rail_ack;
      floor_stable = (floor_model == floor_last && !rail_status.adopting) ? floor_stable + 1 : 0;
      floor_last = floor_model;
      if (floor_stable > StableCycles) begin
        checked_floor++;
        if (rail_floor != vcode_t'(floor_model)) begin
          fail($sformatf("rail floor %0d, expected %0d", rail_floor, floor_model));
        end
      end
    end
  end

  // Every wait in the tests is bounded, and so is the whole run
  longint run_cycles;

  always @(posedge clk) begin
    run_cycles++;
    if (run_cycles > MaxRunCycles) $fatal(1, "tb_dvfs_seq: run exceeded %0d cycles", MaxRunCycles);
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
      clk_lat_min[core]  = low;
      clk_lat_max[core]  = high;
      clk_drop_max[core] = high / 4;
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

  task automatic wait_for(input string what, ref logic flag, input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!flag) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("timed out waiting for %s", what));
        return;
      end
    end
  endtask

  function automatic logic handshakes_idle();
    logic idle;
    idle = !rail_req && !rail_ack;
    for (int core = 0; core < NUM_CORES; core++) idle &= !ratio_req[core] && !ratio_ack[core];
    return idle;
  endfunction

  task automatic show_state();
    $display(
        "  boot_done %0b adopting %0b pending %0b fault %0b rail req %0b code %0d ack %0b acked %0d real %0d target %0d",
        rail_status.boot_done, rail_status.adopting, vf_pending, reg_fault, rail_req, rail_vcode,
        rail_ack, tb_rail_ack, rail_real, rail_status.target);
    for (int core = 0; core < NUM_CORES; core++) begin
      $display(
          "  core %0d req %0b ratio %0d ack %0b acked %0d real %0d target %0d model %0d timed_out %0b hang %0b",
          core, ratio_req[core], ratio[core], ratio_ack[core], tb_ack[core], ratio_real[core],
          core_status[core].target, model_target(core), tb_timed_out[core], clk_hang[core]);
    end
  endtask

  // Waits for a quiet sequencer, then compares the plant with the model
  task automatic settle(input string what);
    int unsigned quiet;
    int unsigned waited;
    quiet  = 0;
    waited = 0;
    while (quiet < SettleQuiet) begin
      // Software clears a regulator fault that a slow acknowledge raised
      if (reg_fault && !rail_hang) clear_fault();
      else @(negedge clk);
      waited++;
      if (handshakes_idle() && rail_status.boot_done && !adopting_model && !vf_pending && !reg_fault) begin
        quiet++;
      end else begin
        quiet = 0;
      end
      if (waited > SettleLimit) begin
        fail($sformatf("%s: sequencer never settled", what));
        show_state();
        return;
      end
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      if ((ratio_real[core] != model_target(core)) || (tb_ack[core] != model_target(core))) begin
        fail($sformatf(
             "%s: core %0d at %0d (acked %0d), expected %0d",
             what,
             core,
             ratio_real[core],
             tb_ack[core],
             model_target(
                 core
             )
             ));
      end
    end
    if ((rail_real != model_rail()) || (tb_rail_ack != model_rail())) begin
      fail($sformatf(
           "%s: rail at %0d (acked %0d), expected %0d", what, rail_real, tb_rail_ack, model_rail()
           ));
    end
  endtask

  task automatic do_reset(input int unsigned length);
    rst_n = 1'b0;
    cycles(length);
    vf_shadow = vf_reset_group();
    rst_n = 1'b1;
  endtask

  // Writes the shadow group and commits it, as software would
  task automatic commit_group(input vf_group_t group);
    if (!group_valid(group)) $fatal(1, "testbench built an invalid V/F group");
    wait_adopted("previous commit");
    if (!pair_valid(vf_active, group))
      $fatal(1, "testbench built a V/F group the register file refuses");
    vf_shadow = group;
    cycles(2);
    commit_pulse = 1'b1;
    @(negedge clk);
    commit_pulse = 1'b0;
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

  function automatic vf_group_t random_group();
    vf_group_t   group;
    int unsigned code;
    code = pick(60, 130);
    for (int r = 0; r < NumRatios; r++) begin
      code += pick(0, 3);
      group.codes[r] = vcode_t'((code > 255) ? 255 : code);
    end
    group.guard     = vcode_t'(pick(0, 8));
    group.ratio_min = ratio_t'(pick(1, 12));
    group.vmax      = vcode_t'(pick(need_of(group, group.ratio_min) + 10, 255));
    if (!group_valid(group)) group.vmax = 8'd255;
    return group;
  endfunction

  // A random group that the register file accepts after the active one
  function automatic vf_group_t random_accepted_group();
    vf_group_t group;
    group = random_group();
    while (!pair_valid(vf_active, group)) group = random_group();
    return group;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_basic();
    $display("test_basic");
    set_latency(0, 6);
    settle("boot");
    for (int round = 0; round < 6; round++) begin
      random_targets(0, 63);
      settle("basic");
    end
  endtask

  task automatic test_random_latency();
    $display("test_random_latency");
    for (int round = 0; round < 120; round++) begin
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

  task automatic test_rail_never_acks();
    int unsigned timeouts_before;
    int unsigned waited;
    $display("test_rail_never_acks");
    set_latency(0, 4);
    reg_timeout = 16'd60;
    set_all_targets(20);
    sw_target[0] = 6'd30;
    settle("rail fault setup");

    timeouts_before = reg_timeouts_seen;
    rail_hang = 1'b1;
    sw_target[0] = 6'd40;
    wait_for("regulator fault", reg_fault, 2000);
    if (!rail_req) fail("rail request withdrawn after its timeout");

    // Decreases still go out, rises do not
    sw_target[NUM_CORES-1] = 6'd12;
    cycles(100);
    if (tb_ack[NUM_CORES-1] != 12) fail("decrease not taken under REG_FAULT");
    sw_target[0] = 6'd30;
    sw_target[NUM_CORES-1] = 6'd50;
    cycles(300);
    if (tb_ack[NUM_CORES-1] != 12) fail("rise taken under REG_FAULT");
    if (reg_timeouts_seen != timeouts_before + 1) begin
      fail($sformatf("%0d regulator timeouts for one request", reg_timeouts_seen - timeouts_before
           ));
    end

    // Fault cleared while the request is still out, then the late acknowledge
    clear_fault();
    cycles(200);
    if (!rail_req || rail_vcode != need_of(vf_active, 40)) fail("outstanding rail request lost");
    rail_hang = 1'b0;
    settle("late rail acknowledge");

    // The acknowledge arrives while the fault is still set
    rail_hang = 1'b1;
    sw_target[0] = 6'd60;
    wait_for("second regulator fault", reg_fault, 2000);
    rail_hang = 1'b0;
    waited = 0;
    while (rail_req || rail_ack) begin
      @(negedge clk);
      waited++;
      if (waited > 1000) begin
        fail("late rail acknowledge never came");
        break;
      end
    end
    if (tb_rail_ack != need_of(vf_active, 60)) fail("late acknowledge not taken for its request");
    sw_target[NUM_CORES-1] = 6'd63;
    cycles(300);
    if (tb_ack[0] == 60) fail("rise taken under REG_FAULT after a late acknowledge");
    if (rail_req) fail("rail request under REG_FAULT after a late acknowledge");
    clear_fault();
    settle("fault cleared after a late acknowledge");
    reg_timeout = 16'h2000;
  endtask

  task automatic test_clock_never_acks();
    int unsigned victim;
    int unsigned rail_before;
    int unsigned waited;
    $display("test_clock_never_acks");
    victim = NUM_CORES - 1;
    set_latency(0, 4);
    clk_timeout = 16'd40;
    set_all_targets(35);
    sw_target[0] = 6'd50;
    settle("clock fault setup");

    // A hung decrease of one core blocks a rail decrease that its own ratios allow
    clk_hang[victim] = 1'b1;
    sw_target[victim] = 6'd34;
    waited = 0;
    while (!tb_timed_out[victim]) begin
      @(negedge clk);
      waited++;
      if (waited > 1000) begin
        fail("hung core never TIMED_OUT");
        break;
      end
    end
    rail_before  = tb_rail_ack;
    sw_target[0] = 6'd40;
    cycles(300);
    if (tb_ack[0] != 40) fail("decrease not taken during a clock fault");
    if ((tb_rail_ack != rail_before) || rail_req) fail("rail moved during a clock fault");
    clk_hang[victim] = 1'b0;
    settle("late clock acknowledge");

    // A rise that hangs, then targets fall behind it
    clk_hang[0] = 1'b1;
    set_all_targets(28);
    cycles(300);
    if (!tb_timed_out[0]) fail("rising core not TIMED_OUT");
    set_all_targets(9);
    cycles(300);
    clk_hang[0] = 1'b0;
    settle("late clock acknowledge on a rise");
    if (clk_timeouts_seen < 2) fail("clock timeouts not seen");
    clk_timeout = 16'h0400;
  endtask

  task automatic test_table_during_transition();
    $display("test_table_during_transition");
    for (int round = 0; round < 6; round++) begin
      set_latency(2, 40);
      random_targets(0, 63);
      cycles(pick(5, 60));
      wait_adopted("previous table");
      commit_group(random_accepted_group());
      cycles(pick(0, 100));
      random_targets(0, 63);
      wait_adopted("table during transition");
      settle("table during transition");
    end
    commit_group(vf_reset_group());
    wait_adopted("table back to reset");
    settle("table back to reset");
  endtask

  // Old table 140 for ratios 0 to 8, guard 2, rail acked at 142, every core
  // at 8, new table 150 for ratios 0 to 8
  function automatic vf_group_t flat_group(input int unsigned low_code, input int unsigned vmax);
    /* verilator no_inline_task */
    vf_group_t group;
    group = linear_group(0, 0, 2, vmax, 8);
    for (int r = 0; r < NumRatios; r++) begin
      group.codes[r] = vcode_t'((r <= 8) ? low_code : (low_code + 2 * (r - 8) > 255) ? 255 : low_code + 2 * (r - 8));
    end
    return group;
  endfunction

  task automatic expect_adoption(input string what, input int unsigned cap_top,
                                 input int unsigned rail);
    wait_adopted(what);
    if ((last_cap_top != cap_top) || (last_adopt_rail != rail)) begin
      fail($sformatf(
           "%s: adopted with highest cap %0d and rail %0d, expected %0d and %0d",
           what,
           last_cap_top,
           last_adopt_rail,
           cap_top,
           rail
           ));
    end
  endtask

  task automatic test_adoption_caps();
    vf_group_t new_group;
    $display("test_adoption_caps");
    set_latency(0, 8);

    // Rail raised under the old table, then adopted
    set_all_targets(8);
    commit_group(flat_group(140, 200));
    wait_adopted("flat table");
    settle("flat table");
    if (tb_rail_ack != 142) fail($sformatf("setup rail %0d, expected 142", tb_rail_ack));
    commit_group(flat_group(150, 200));
    expect_adoption("raise case", 8, 152);
    settle("raise case");

    // Old VMAX 148: only ratios up to 5 fit both tables. The register file
    // refuses VMAX 148 straight after the 150 table, so it comes in two steps.
    commit_group(flat_group(140, 200));
    wait_adopted("flat table again");
    commit_group(flat_group(140, 148));
    wait_adopted("capped old table");
    settle("capped old table");
    new_group = flat_group(150, 200);
    for (int r = 0; r <= 5; r++) new_group.codes[r] = 8'd140;
    commit_group(new_group);
    expect_adoption("cap case", 5, 142);
    settle("cap case");

    // Only ratio 0 fits both: every core goes to ratio 0 first, and the rail
    // already covers it
    commit_group(flat_group(140, 148));
    wait_adopted("capped old table again");
    settle("capped old table again");
    new_group = flat_group(150, 200);
    new_group.codes[0] = 8'd140;
    commit_group(new_group);
    expect_adoption("ratio zero case", 0, 142);
    settle("ratio zero case");

    commit_group(vf_reset_group());
    wait_adopted("reset table");
    settle("reset table");
  endtask

  // A ratio decrease ends at each offset before a boundary with a commit
  // pending, so that in one of them the last acknowledge falls in the
  // boundary cycle and holds the adoption to the next boundary. The codes of
  // ratios 4 to 8 are equal, so the rail does not move.
  task automatic test_adoption_ack_at_boundary();
    vf_group_t   group;
    int unsigned held_before;
    $display("test_adoption_ack_at_boundary");
    set_latency(0, 0);
    group           = flat_group(140, 200);
    group.ratio_min = 8'd4;
    commit_group(group);
    wait_adopted("flat table");
    held_before = held_at_boundary;
    for (int offset = 2; offset <= 16; offset++) begin
      set_all_targets(8);
      settle("before the offset");
      while (!boundary) @(negedge clk);
      commit_group(group);
      while (boundary_count != boundary_period - offset) @(negedge clk);
      set_all_targets(4);
      wait_adopted("offset commit");
    end
    if (held_at_boundary == held_before) begin
      fail("no acknowledge fell in a boundary cycle with a commit pending");
    end
    commit_group(vf_reset_group());
    wait_adopted("reset table");
    set_latency(0, 4);
    set_all_targets(BootRatio);
    settle("reset table");
  endtask

  task automatic test_mode_switch();
    $display("test_mode_switch");
    for (int round = 0; round < 8; round++) begin
      set_latency(10, 60);
      random_targets(0, 63);
      send_auto(0, 63);
      cycles(pick(20, 120));
      auto_mode = !auto_mode;
      cycles(pick(0, 80));
      if (pick(0, 1) == 1) send_auto(0, 63);
      cycles(pick(0, 80));
      auto_mode = !auto_mode;
      cycles(pick(0, 40));
      if (pick(0, 1) == 1) auto_mode = !auto_mode;
      settle("mode switch");
    end
    auto_mode = 1'b0;
    settle("mode switch end");
  endtask

  task automatic test_targets_during_rise();
    int unsigned waited;
    $display("test_targets_during_rise");
    set_latency(0, 4);
    set_all_targets(20);
    settle("rise setup");

    rail_lat_min = 400;
    rail_lat_max = 400;
    for (int core = 1; core < NUM_CORES; core++) sw_target[core] = 6'd40;
    wait_for("rail raise", rail_req, 100);

    // A cut during the rise goes out at once
    sw_target[0] = 6'd10;
    waited = 0;
    while (!(ratio_req[0] && ratio[0] == 10)) begin
      @(negedge clk);
      waited++;
      if (waited > CutLatency) begin
        fail("cut waited behind the rail rise");
        break;
      end
    end
    if (!rail_req) fail("rail rise finished before the cut was checked");

    // A further target during the rise
    sw_target[NUM_CORES-1] = 6'd50;
    cycles(100);
    sw_target[1] = 6'd45;
    settle("targets during rise");
    set_latency(0, 4);
  endtask

  // A rise that is legal at the acknowledged code must not wait for a rail
  // raise made for another core
  task automatic test_raise_during_rail_rise();
    int unsigned raised;
    $display("test_raise_during_rail_rise");
    for (int round = 0; round < 12; round++) begin
      set_latency(0, 4);
      set_all_targets(30);
      sw_target[0] = 6'd12;
      settle("raise during rail rise setup");

      // Slow regulator, rail raised for the last core
      rail_lat_min = 300;
      rail_lat_max = 300;
      sw_target[NUM_CORES-1] = 6'd50;
      wait_for("rail raise", rail_req, 100);
      if (need_of(vf_active, 50) <= tb_rail_ack) fail("setup rail request is not a raise");
      cycles(pick(0, 200));

      raised = pick(13, 30);
      if (need_of(vf_active, raised) > tb_rail_ack) fail("setup raise not legal at the acked code");
      if (!rail_req || ratio_req[0]) fail("setup not idle on core 0 during the rail raise");
      sw_target[0] = ratio_t'(raised);
      for (int latency = 1; latency <= RaiseLatency; latency++) begin
        @(negedge clk);
        if (ratio_req[0] != (latency == RaiseLatency)) begin
          fail($sformatf(
               "core 0 rise to %0d: request %0b %0d cycles after its target", raised,
               ratio_req[0], latency));
        end
      end
      if (ratio[0] != raised) fail($sformatf("core 0 requested %0d, target %0d", ratio[0], raised));
      if (!rail_req) fail("rail raise ended before the rise was checked");
      settle("raise during rail rise");
    end
    set_latency(0, 4);
  endtask

  // A third target set lands at every cycle offset of a transition, with
  // fixed latencies so that each offset is a distinct interleaving
  task automatic test_target_race();
    $display("test_target_race");
    for (int offset = 0; offset < 48; offset++) begin
      set_latency(0, 4);
      set_all_targets(40);
      settle("race setup down");
      set_latency(6, 6);
      clk_lat_min[0] = 1;
      clk_lat_max[0] = 1;
      rail_lat_min   = 5;
      rail_lat_max   = 5;
      set_all_targets(10);
      cycles(offset);
      sw_target[0] = 6'd35;
      settle("race during a fall");

      set_latency(0, 4);
      set_all_targets(10);
      settle("race setup up");
      set_latency(6, 6);
      clk_lat_min[0] = 1;
      clk_lat_max[0] = 1;
      rail_lat_min   = 5;
      rail_lat_max   = 5;
      set_all_targets(40);
      cycles(offset);
      sw_target[0] = 6'd12;
      sw_target[NUM_CORES-1] = 6'd50;
      settle("race during a rise");
    end
  endtask

  // Targets move in every cycle of a rail decrease, so that decreases are
  // decided while some target rises
  task automatic test_lower_race();
    int unsigned lowers_before;
    int unsigned races_before;
    $display("test_lower_race");
    lowers_before = rail_lowers;
    races_before  = race_lowers;
    for (int round = 0; round < 40; round++) begin
      set_latency(0, 4);
      set_all_targets(40);
      settle("lower race setup");
      set_latency(1, 3);
      rail_lat_min = 2;
      rail_lat_max = 2 + round % 5;
      set_all_targets(10);
      for (int cycle = 0; cycle < 160; cycle++) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          if ((core < 2) || (pick(0, 3) == 0)) begin
            sw_target[core] = ratio_t'((pick(0, 7) == 0) ? pick(30, 50) : pick(8, 14));
          end
        end
        @(negedge clk);
      end
      settle("lower race");
    end
    if (rail_lowers == lowers_before) fail("no rail decrease while the targets moved");
    if (race_lowers == races_before) fail("no rail decrease decided as a target rose");
    $display("  %0d rail decreases, %0d of them decided as a target rose",
             rail_lowers - lowers_before, race_lowers - races_before);
  endtask

  // Clock timeouts at CLK_TIMEOUT values around the tick steps, with the hung
  // requests rising at staggered cycles
  task automatic test_clock_timeout_window();
    int unsigned timeouts[12] = '{1, 2, 5, 127, 128, 129, 200, 255, 256, 700, 1000, 4000};
    $display("test_clock_timeout_window");
    foreach (timeouts[i]) begin
      set_latency(0, 4);
      clk_timeout = 16'(timeouts[i]);
      set_all_targets(20);
      settle("timeout window setup");
      for (int core = 0; core < NUM_CORES; core++) clk_hang[core] = 1'b1;
      for (int core = 0; core < NUM_CORES; core++) begin
        sw_target[core] = ratio_t'(12 + core % 4);
        cycles(pick(0, 2 * tick_period(timeouts[i]) + 3));
      end
      cycles(clk_deadline(timeouts[i]) + 20);
      for (int core = 0; core < NUM_CORES; core++) begin
        if (!tb_timed_out[core]) begin
          fail($sformatf("core %0d not TIMED_OUT at CLK_TIMEOUT %0d", core, timeouts[i]));
        end
        clk_hang[core] = 1'b0;
      end
      settle("timeout window");
    end
    clk_timeout = 16'h0400;
  endtask

  // A rail request rises with rail_hang set and REG_TIMEOUT at its first
  // value, and DVFS_TIMEOUT is written at given cycles after the rise. A
  // value set at a falling edge is seen from that cycle, which is the cycle
  // after the access cycle of a register write. The expected cycle of the
  // timeout pulse, counted from the rise, follows from Timeouts and faults:
  // the request times out in the first cycle in which its wait has reached
  // the present REG_TIMEOUT, and the pulse is out one cycle later.
  task automatic rail_timeout_case(input string what, input int unsigned first_timeout,
                                   input int unsigned write_at, input int unsigned write_value,
                                   input int unsigned rewrite_at,
                                   input int unsigned rewrite_value,
                                   input int unsigned expected);
    longint rise;
    longint pulse;
    set_latency(0, 4);
    set_all_targets(20);
    reg_timeout = 16'h2000;
    settle({what, " setup"});

    reg_timeout  = 16'(first_timeout);
    rail_hang    = 1'b1;
    sw_target[0] = 6'd40;
    wait_for("rail request", rail_req, 100);
    rise  = run_cycles;
    pulse = 0;
    while ((pulse == 0) && (run_cycles <= rise + expected + 20)) begin
      if (reg_timeout_pulse) pulse = run_cycles;
      if (run_cycles == rise + write_at) reg_timeout = 16'(write_value);
      if ((rewrite_at != 0) && (run_cycles == rise + rewrite_at)) reg_timeout = 16'(rewrite_value);
      @(negedge clk);
    end
    if (pulse != rise + expected) begin
      fail($sformatf(
           "%s: regulator timeout pulse %0d cycles after the rise, expected %0d",
           what,
           (pulse == 0) ? -1 : pulse - rise,
           expected
           ));
    end

    rail_hang   = 1'b0;
    reg_timeout = 16'h2000;
    if (reg_fault) clear_fault();
    settle(what);
  endtask

  // A ratio request of core 0 rises with its acknowledge held back, and
  // DVFS_TIMEOUT is written at given cycles after the rise. The cycle in
  // which TIMED_OUT first shows, counted from the rise, must lie in the
  // window that Timeouts and faults gives: the request times out at the
  // first tick at which the ticks before it have reached the tick count of
  // the present CLK_TIMEOUT, and TIMED_OUT shows from the next cycle.
  task automatic clock_timeout_case(input string what, input int unsigned first_timeout,
                                    input int unsigned write_at, input int unsigned write_value,
                                    input int unsigned rewrite_at,
                                    input int unsigned rewrite_value,
                                    input int unsigned earliest, input int unsigned latest);
    longint rise;
    longint shown;
    int unsigned waited;
    set_latency(0, 4);
    set_all_targets(35);
    clk_timeout = 16'h0400;
    settle({what, " setup"});

    clk_timeout  = 16'(first_timeout);
    clk_hang[0]  = 1'b1;
    sw_target[0] = 6'd30;
    waited       = 0;
    while (!ratio_req[0] && (waited < 100)) begin
      @(negedge clk);
      waited++;
    end
    if (!ratio_req[0]) fail($sformatf("%s: core 0 never requested", what));
    rise  = run_cycles;
    shown = 0;
    while ((shown == 0) && (run_cycles <= rise + latest + 20)) begin
      if (core_status[0].timed_out) begin
        shown = run_cycles;
        if (!clk_timeout_pulse) fail($sformatf("%s: TIMED_OUT without the timeout pulse", what));
      end
      if (run_cycles == rise + write_at) clk_timeout = 16'(write_value);
      if ((rewrite_at != 0) && (run_cycles == rise + rewrite_at)) clk_timeout = 16'(rewrite_value);
      @(negedge clk);
    end
    if ((shown < rise + earliest) || (shown > rise + latest)) begin
      fail($sformatf(
           "%s: TIMED_OUT %0d cycles after the rise, expected %0d to %0d",
           what,
           (shown == 0) ? -1 : shown - rise,
           earliest,
           latest
           ));
    end

    clk_hang[0] = 1'b0;
    clk_timeout = 16'h0400;
    settle(what);
  endtask

  task automatic test_timeout_writes();
    $display("test_timeout_writes");

    // Lowered below the wait: out in the cycle after the write
    rail_timeout_case("REG_TIMEOUT lowered below the wait", 16'h2000, 40, 20, 0, 0, 41);
    rail_timeout_case("REG_TIMEOUT lowered to the wait", 16'h2000, 40, 41, 0, 0, 41);
    rail_timeout_case("REG_TIMEOUT lowered above the wait", 16'h2000, 40, 42, 0, 0, 42);

    // Raised: the wait runs to the new value
    rail_timeout_case("REG_TIMEOUT raised", 30, 10, 80, 0, 0, 80);

    // Zero stops the timeout, and every cycle waited counts after it
    rail_timeout_case("REG_TIMEOUT zero, then below the wait", 30, 10, 0, 100, 60, 101);
    rail_timeout_case("REG_TIMEOUT zero, then above the wait", 30, 5, 0, 20, 200, 200);

    // P = 1: lowered to or below the wait, out in the cycle after the write
    clock_timeout_case("CLK_TIMEOUT lowered below the wait", 100, 50, 20, 0, 0, 51, 51);
    clock_timeout_case("CLK_TIMEOUT lowered to the wait", 100, 30, 31, 0, 0, 31, 31);
    clock_timeout_case("CLK_TIMEOUT lowered above the wait", 100, 30, 32, 0, 0, 32, 32);
    clock_timeout_case("CLK_TIMEOUT raised", 40, 10, 90, 0, 0, 90, 90);

    // Ticks stop at zero: 10 ticks before it, 19 more for a limit of 29
    clock_timeout_case("CLK_TIMEOUT zero, then above the ticks", 40, 10, 0, 60, 30, 80, 80);
    clock_timeout_case("CLK_TIMEOUT zero, then below the ticks", 40, 10, 0, 60, 8, 61, 61);

    // P = 8 kept: the first or second tick after the write, or the bound
    // 600 to 1014 on L for a write before the new value is reached
    clock_timeout_case("CLK_TIMEOUT lowered below the wait, P 8", 1000, 700, 600, 0, 0, 701, 716);
    clock_timeout_case("CLK_TIMEOUT raised, P 8", 600, 300, 1000, 0, 0, 1000, 1014);

    // P changed: 50 ticks of 8 cycles, then ticks of one cycle up to 99
    clock_timeout_case("CLK_TIMEOUT lowered, P 8 to 1", 1000, 400, 100, 0, 0, 450, 450);

    // P changed: 100 ticks of one cycle reach the 100 ticks of 200 cycles
    clock_timeout_case("CLK_TIMEOUT raised, P 1 to 2", 120, 100, 200, 0, 0, 101, 102);
  endtask

  task automatic test_reset_mid_transition();
    $display("test_reset_mid_transition");
    for (int round = 0; round < 6; round++) begin
      set_latency(5, 120);
      random_targets(0, 63);
      cycles(pick(10, 200));
      random_targets(0, 63);
      cycles(pick(0, 50));
      do_reset(pick(1, 8));
      random_targets(0, 63);
      settle("reset mid transition");
    end
  endtask

  task automatic test_guard_band();
    vf_group_t   group;
    int unsigned waited;
    $display("test_guard_band");
    set_latency(0, 6);
    for (int r = 0; r < NumRatios; r++) begin
      group.codes[r] = vcode_t'((r <= 30) ? 120 + 2 * r : 184 + 2 * (r - 31));
    end
    group.guard     = 8'd4;
    group.vmax      = 8'd250;
    group.ratio_min = 6'd8;
    if (group.codes[30] != 180 || group.codes[31] != 184) $fatal(1, "guard band table");
    set_all_targets(8);
    sw_target[0] = 6'd30;
    commit_group(group);
    wait_adopted("guard band table");
    settle("guard band setup");
    if (tb_rail_ack != 184) fail($sformatf("guard band setup rail %0d, expected 184", tb_rail_ack));

    rail_lat_min = 150;
    rail_lat_max = 150;
    sw_target[0] = 6'd31;
    waited = 0;
    while (tb_rail_ack < 188) begin
      @(negedge clk);
      waited++;
      if (ratio_req[0] && ratio[0] == 31) begin
        fail("ratio 31 requested before the rail acknowledged 188");
        break;
      end
      if (waited > 2000) begin
        fail("rail never reached 188");
        break;
      end
    end
    set_latency(0, 6);
    settle("guard band");
    commit_group(vf_reset_group());
    wait_adopted("reset table after guard band");
    settle("reset table after guard band");
  endtask

  task automatic test_late_ack_after_reset();
    int unsigned waited;
    $display("test_late_ack_after_reset");
    set_latency(0, 4);
    clk_timeout = 16'h0400;
    set_all_targets(8);
    sw_target[0] = 6'd20;
    settle("late ack setup");

    // Core 0 starts running at 40 and its acknowledge is held back
    clk_hang[0] = 1'b1;
    sw_target[0] = 6'd40;
    waited = 0;
    while (!(ratio_req[0] && ratio[0] == 40)) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) begin
        fail("ratio 40 never requested");
        break;
      end
    end
    cycles(5);
    if (ratio_real[0] != 40) fail("clock generator did not take ratio 40");
    set_all_targets(8);
    do_reset(3);
    if (!armed) fail("plant check not kept through the reset");
    cycles(PreResetLateAck);
    if (rail_status.boot_done) fail("BOOT_DONE while a clock generator was still busy");
    clk_hang[0] = 1'b0;
    settle("late ack after reset");
  endtask

  task automatic test_random_soak(input int unsigned rounds);
    $display("test_random_soak");
    for (int round = 0; round < rounds; round++) begin
      set_latency(pick(0, 4), pick(4, 80));
      random_targets(0, 63);
      case (pick(
          0, 9
      ))
        0: send_auto(0, 63);
        1: auto_mode = !auto_mode;
        2: if (!vf_pending) commit_group(random_accepted_group());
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
          clk_timeout = 16'(pick(10, 100));
          clk_hang[pick(0, NUM_CORES-1)] = 1'b1;
          cycles(pick(50, 300));
          for (int core = 0; core < NUM_CORES; core++) clk_hang[core] = 1'b0;
        end
        5: do_reset(pick(1, 5));
        default: ;
      endcase
      cycles(pick(0, 120));
      if (reg_fault && !rail_hang) clear_fault();
      if (round % 10 == 9) begin
        if (reg_fault) clear_fault();
        settle("soak");
      end
    end
    auto_mode   = 1'b0;
    reg_timeout = 16'h2000;
    clk_timeout = 16'h0400;
    if (reg_fault) clear_fault();
    wait_adopted("soak end");
    commit_group(vf_reset_group());
    wait_adopted("soak reset table");
    settle("soak end");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int unsigned seed_arg;
    if (!$value$plusargs("seed=%d", seed_arg)) seed_arg = 32'd20240 + NUM_CORES;
    seed              = seed_arg;
    random_state      = (seed_arg == 0) ? 32'h1 : seed_arg;
    errors            = 0;
    checked_real      = 0;
    run_cycles        = 0;
    checked_port      = 0;
    ratio_requests    = 0;
    rail_requests     = 0;
    adoptions         = 0;
    held_at_boundary  = 0;
    boots             = 0;
    clk_timeouts_seen = 0;
    rail_lowers       = 0;
    race_lowers       = 0;
    last_clk_timeout  = 0;
    clk_late_max      = 0;
    reg_timeouts_seen = 0;
    checked_floor     = 0;
    floor_last        = 0;
    armed             = 1'b0;
    arm_keep          = 1'b0;
    prev_active       = vf_reset_group();
    prev_auto_mode    = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      prev_sw[core]   = BootRatio;
      prev_auto[core] = RatioMinReset;
      clk_hang[core]  = 1'b0;
    end
    reset_tracking();

    rst_n             = 1'b0;
    boundary_period   = DefaultPeriod;
    auto_mode         = 1'b0;
    reg_timeout       = 16'h2000;
    clk_timeout       = 16'h0400;
    vf_shadow         = vf_reset_group();
    commit_pulse      = 1'b0;
    fault_clear_pulse = 1'b0;
    auto_valid        = 1'b0;
    auto_target       = '0;
    rail_hang         = 1'b0;
    set_latency(0, 4);
    set_all_targets(BootRatio);
    cycles(4);
    rst_n = 1'b1;

    test_basic();
    test_random_latency();
    test_rail_never_acks();
    test_clock_never_acks();
    test_clock_timeout_window();
    test_timeout_writes();
    test_table_during_transition();
    test_adoption_caps();
    test_adoption_ack_at_boundary();
    test_mode_switch();
    test_targets_during_rise();
    test_raise_during_rail_rise();
    test_target_race();
    test_lower_race();
    test_reset_mid_transition();
    test_guard_band();
    test_late_ack_after_reset();
    test_random_soak(SoakRounds);

    errors += rail_errors;
    for (int core = 0; core < NUM_CORES; core++) errors += clk_errors[core];
    $display(
        "tb_dvfs_seq NUM_CORES=%0d seed=%0d: invariant checked on the plant in %0d cycles, on the ports in %0d cycles",
        NUM_CORES, seed_arg, checked_real, checked_port);
    $display(
        "  %0d ratio requests, %0d rail requests, %0d adoptions, %0d boots, %0d clock timeouts, %0d regulator timeouts",
        ratio_requests, rail_requests, adoptions, boots, clk_timeouts_seen, reg_timeouts_seen);
    $display("  clock timeouts seen up to %0d cycles after CLK_TIMEOUT", clk_late_max);
    $display("  rail floor checked in %0d cycles", checked_floor);
    $display("  %0d boundaries with an adoption held by an acknowledge falling in them",
             held_at_boundary);
    if (errors != 0) begin
      $fatal(1, "tb_dvfs_seq: FAIL with %0d errors", errors);
    end
    $display("tb_dvfs_seq: PASS");
    $finish;
  end

endmodule
