// ============================================================================
// tb_formal_rails.sv : random stimulus for the per-core rail proof wrapper
// ============================================================================

// The run fails on any failed assertion or assumption, and when a property
// was never exercised
/* verilator lint_off BLKSEQ */
module tb_formal_rails;
  import mvp_pkg::*;
  import mvp_fv_pkg::*;

  // verilog_format: off
  localparam int unsigned NumCores    = 2;
  localparam int unsigned RunCycles   = 300_000;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned ResetPeriod = 30_000;
  // verilog_format: on

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Random numbers
  // --------------------------------------------------------------------------
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic longint unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned pick(int unsigned span);
    return 32'(next_random() % 64'(span));
  endfunction

  function automatic logic chance(int unsigned percent);
    return pick(100) < percent;
  endfunction

  // Non-decreasing table with a HEADROOM, which usually passes the commit
  // check and is sometimes broken
  function automatic vf_group_t random_group();
    vf_group_t   group;
    int unsigned code;
    code = 40 + pick(40);
    for (int r = 0; r < NumRatios; r++) begin
      group.codes[r] = vcode_t'(code);
      code += pick(4);
      if (code > 200) begin
        code = 200;
      end
    end
    group.guard     = vcode_t'(pick(8));
    group.headroom  = vcode_t'(pick(20));
    group.vmax      = vcode_t'(200 + pick(41));
    group.ratio_min = ratio_t'(pick(16));
    if (group.vmax > ResyncCoreVcode + group.headroom && chance(90)) begin
      group.vmax = ResyncCoreVcode + group.headroom;
    end
    if (chance(10)) begin
      group.codes[pick(NumRatios)] = vcode_t'(pick(256));
    end
    return group;
  endfunction

  // Handshake responder: the acknowledge follows the request after a random
  // delay in both directions
  function automatic logic respond(logic req, logic ack, int unsigned percent);
    if (req != ack && chance(percent)) begin
      return req;
    end
    return ack;
  endfunction

  // --------------------------------------------------------------------------
  // Wrapper
  // --------------------------------------------------------------------------
  logic                       boundary;
  logic                       auto_mode;
  logic                       auto_mode_seen;
  logic                       cfg_written;
  logic        [        15:0] reg_timeout;
  logic        [        15:0] clk_timeout;
  logic        [        15:0] core_timeout;
  logic                       reg_fault;
  logic        [NumCores-1:0] core_fault;
  ratio_t      [NumCores-1:0] sw_target;
  ratio_t      [NumCores-1:0] sw_target_seen;
  target_set_t                auto_target;
  logic                       auto_target_valid;
  logic                       shadow_write;
  vf_group_t                  shadow_data;
  logic                       commit;
  logic                       rail_ack;
  logic        [NumCores-1:0] ratio_ack;
  logic        [NumCores-1:0] core_vack;
  logic                       rail_stale;
  vcode_t                     rail_stale_code;
  logic        [NumCores-1:0] ratio_stale;
  ratio_t      [NumCores-1:0] ratio_stale_code;
  logic        [NumCores-1:0] vreg_stale;
  vcode_t      [NumCores-1:0] vreg_stale_code;

  mvp_fv_dvfs_rails #(
      .NUM_CORES(NumCores)
  ) u_rails (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .boundary_i         (boundary),
      .auto_mode_i        (auto_mode),
      .cfg_written_i      (cfg_written),
      .reg_timeout_i      (reg_timeout),
      .clk_timeout_i      (clk_timeout),
      .core_timeout_i     (core_timeout),
      .reg_fault_i        (reg_fault),
      .core_fault_i       (core_fault),
      .sw_target_i        (sw_target),
      .auto_target_i      (auto_target),
      .auto_target_valid_i(auto_target_valid),
      .shadow_write_i     (shadow_write),
      .shadow_data_i      (shadow_data),
      .commit_i           (commit),
      .rail_ack_i         (rail_ack),
      .ratio_ack_i        (ratio_ack),
      .core_vack_i        (core_vack),
      .rail_stale_i       (rail_stale),
      .rail_stale_code_i  (rail_stale_code),
      .ratio_stale_i      (ratio_stale),
      .ratio_stale_code_i (ratio_stale_code),
      .vreg_stale_i       (vreg_stale),
      .vreg_stale_code_i  (vreg_stale_code)
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  int unsigned cycle;
  int unsigned synced_cycles;
  int unsigned rail_moves;
  int unsigned core_moves;
  int unsigned adoptions;
  int unsigned headroom_changes;
  int unsigned rail_percent;
  int unsigned clock_percent;
  int unsigned vreg_percent;

  initial begin
    rst_n             = 1'b1;
    boundary          = 1'b0;
    auto_mode         = 1'b0;
    auto_mode_seen    = 1'b0;
    cfg_written       = 1'b0;
    reg_timeout       = 16'd40;
    clk_timeout       = 16'd30;
    core_timeout      = 16'd35;
    reg_fault         = 1'b0;
    core_fault        = '0;
    sw_target         = {NumCores{BootRatio}};
    sw_target_seen    = {NumCores{BootRatio}};
    auto_target       = '0;
    auto_target_valid = 1'b0;
    shadow_write      = 1'b0;
    shadow_data       = vf_reset_group(1'b1);
    commit            = 1'b0;
    rail_ack          = 1'b0;
    ratio_ack         = '0;
    core_vack         = '0;
    rail_stale        = 1'b1;
    rail_stale_code   = 8'd250;
    ratio_stale       = 2'b01;
    ratio_stale_code  = {NumCores{6'd63}};
    vreg_stale        = 2'b10;
    vreg_stale_code   = {NumCores{8'd30}};
    synced_cycles     = 0;
    rail_moves        = 0;
    core_moves        = 0;
    adoptions         = 0;
    headroom_changes  = 0;
    rail_percent      = 25;
    clock_percent     = 35;
    vreg_percent      = 30;
    #1 rst_n = 1'b0;

    for (cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      if (cycle % ResetPeriod == ResetCycles) begin
        rst_n = 1'b1;
      end else if (cycle % ResetPeriod == 0 && cycle != 0) begin
        rst_n           = 1'b0;
        rail_stale      = chance(50);
        rail_stale_code = vcode_t'(pick(256));
        for (int unsigned core = 0; core < NumCores; core++) begin
          ratio_stale[core]      = chance(50);
          ratio_stale_code[core] = ratio_t'(pick(NumRatios));
          vreg_stale[core]       = chance(50);
          vreg_stale_code[core]  = vcode_t'(pick(256));
        end
      end
      #1;

      // Plants slow down and speed up now and then, and one may go silent
      // for a while
      if (chance(1)) begin
        rail_percent  = chance(5) ? 0 : 5 + pick(60);
        clock_percent = chance(5) ? 0 : 5 + pick(60);
        vreg_percent  = chance(5) ? 0 : 5 + pick(60);
      end

      boundary          = chance(1);
      auto_mode         = chance(1) ? !auto_mode : auto_mode;
      auto_target_valid = chance(2);
      for (int unsigned core = 0; core < MaxCores; core++) begin
        auto_target.ratio[core] = ratio_t'(pick(NumRatios));
      end
      if (chance(3)) begin
        sw_target[pick(NumCores)] = ratio_t'(pick(NumRatios));
      end
      if (chance(1)) begin
        reg_fault = !reg_fault && chance(20);
      end
      for (int unsigned core = 0; core < NumCores; core++) begin
        if (u_rails.core_timeout[core]) begin
          core_fault[core] = 1'b1;
        end else if (core_fault[core] && chance(1)) begin
          core_fault[core] = 1'b0;
        end
      end
      shadow_write = chance(1);
      if (shadow_write) begin
        shadow_data = random_group();
      end
      commit   = chance(2);
      rail_ack = respond(u_rails.rail_req, rail_ack, rail_percent);
      for (int unsigned core = 0; core < NumCores; core++) begin
        ratio_ack[core] = respond(u_rails.ratio_req[core], ratio_ack[core], clock_percent);
        core_vack[core] = respond(u_rails.core_vreq[core], core_vack[core], vreg_percent);
      end

      // The write strobe marks every cycle that shows a new CORE_REQ or CTRL
      // value, and a write of an unchanged value every 16 cycles
      cfg_written = (sw_target != sw_target_seen) || (auto_mode != auto_mode_seen)
          || (cycle % 16 == 5);
      sw_target_seen = sw_target;
      auto_mode_seen = auto_mode;

      // Exercise counts
      @(posedge clk);
      if (u_rails.synced) synced_cycles++;
      if (u_rails.synced && u_rails.rail_ack_rise) rail_moves++;
      for (int unsigned core = 0; core < NumCores; core++) begin
        if (u_rails.synced && u_rails.core_vreq[core] && core_vack[core]) core_moves++;
      end
      if (u_rails.vf_adopt && u_rails.vf_pending_q) begin
        adoptions++;
        if (u_rails.vf_shadow_q.headroom != u_rails.vf_active_q.headroom) headroom_changes++;
      end
    end

    $display("tb_formal_rails: %0d cycles, %0d synced, %0d rail moves, %0d core code moves",
             RunCycles, synced_cycles, rail_moves, core_moves);
    $display("tb_formal_rails: %0d adoptions, %0d with a HEADROOM change", adoptions,
             headroom_changes);
    if (rail_moves == 0 || core_moves == 0 || adoptions == 0 || headroom_changes == 0) begin
      $fatal(1, "tb_formal_rails: a property was never exercised");
    end
    $display("tb_formal_rails: PASS");
    $finish;
  end

endmodule
