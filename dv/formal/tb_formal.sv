// ============================================================================
// tb_formal.sv : random stimulus for the proof wrappers in simulation
// ============================================================================

// Drives every proof wrapper with random traffic that keeps its assumptions,
// so the same assertions also run in Verilator. The run fails on any failed
// assertion or assumption, and when a property was never exercised.
/* verilator lint_off BLKSEQ */
module tb_formal;
  import mvp_pkg::*;

  localparam int unsigned NumCores    = 2;
  localparam int unsigned RunCycles   = 200_000;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned ResetPeriod = 25_000;
  localparam ratio_t      DirectedRatio = 6'd30;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Random numbers
  // --------------------------------------------------------------------------
  longint unsigned rng_state = 64'h2545_F491_4F6C_DD1D;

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

  // Thermometer code with a few bubbles, sometimes all ones or all zeros
  function automatic sensor_code_t droop_sample(int unsigned level);
    sensor_code_t code;
    code = '0;
    for (int unsigned bit_index = 0; bit_index < SensorW; bit_index++) begin
      code[bit_index] = bit_index < level;
    end
    if (chance(10)) begin
      code[pick(SensorW)] ^= 1'b1;
    end
    if (chance(3)) begin
      code = chance(50) ? '1 : '0;
    end
    return code;
  endfunction

  // Non-decreasing table that usually passes the commit check
  function automatic vf_group_t random_group();
    vf_group_t group;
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
    group.vmax      = vcode_t'(200 + pick(41));
    group.ratio_min = ratio_t'(pick(16));
    if (chance(10)) begin
      group.codes[pick(NumRatios)] = vcode_t'(pick(256));
    end
    return group;
  endfunction

  // --------------------------------------------------------------------------
  // APB master, one per top-level wrapper
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic        psel;
    logic        penable;
    logic        pwrite;
    addr_t       paddr;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
  } apb_t;

  function automatic addr_t core_reg(int unsigned core, addr_t offset);
    return RegCoreBase + addr_t'(CoreStride * core) + offset;
  endfunction

  // Droop traffic: mostly droop configuration, some lock and other writes
  function automatic apb_t droop_transfer();
    apb_t transfer;
    int unsigned choice;
    transfer.psel    = 1'b1;
    transfer.penable = 1'b0;
    transfer.pwrite  = chance(85);
    transfer.pstrb   = chance(95) ? 4'hF : 4'(pick(16));
    transfer.pwdata  = 32'(next_random());
    choice           = pick(100);
    if (choice < 40) begin
      transfer.paddr = core_reg(pick(NumCores), CoreDroopCfg);
      transfer.pwdata[29:27] = '0;
    end else if (choice < 75) begin
      transfer.paddr = core_reg(pick(NumCores), CoreDroopCal);
      transfer.pwdata[23:16] = 8'(pick(4));
    end else if (choice < 77) begin
      transfer.paddr  = RegCtrl;
      transfer.pwdata = 32'(chance(5));
    end else if (choice < 87) begin
      transfer.paddr = RegThrottleCfg;
    end else begin
      transfer.paddr = addr_t'(pick(1 << AddrW)) & ~addr_t'(3);
    end
    return transfer;
  endfunction

  // V/F shadow words written to the top level: a reset-shaped table at a
  // base that moves now and then, so that most commits pass and some refuse
  int unsigned vf_base = VfResetBase;

  function automatic logic [31:0] vf_word(int unsigned word);
    logic [31:0] data;
    for (int unsigned k = 0; k < 4; k++) begin
      data[8*k+:8] = 8'(vf_base + VfResetStep * (4 * word + k));
    end
    return data;
  endfunction

  // DVFS traffic: targets, mode, timeouts, V/F shadow writes and commits
  function automatic apb_t dvfs_transfer();
    apb_t transfer;
    int unsigned choice;
    transfer.psel    = 1'b1;
    transfer.penable = 1'b0;
    transfer.pwrite  = chance(85);
    transfer.pstrb   = 4'hF;
    transfer.pwdata  = 32'(next_random());
    choice           = pick(100);
    if (choice < 55) begin
      transfer.paddr  = core_reg(pick(NumCores), CoreReq);
    end else if (choice < 65) begin
      transfer.paddr  = RegCtrl;
      transfer.pwdata = {30'd0, 1'(chance(50)), 1'b0};
    end else if (choice < 75) begin
      transfer.paddr  = RegCommit;
      transfer.pwdata = 32'(pick(8));
    end else if (choice < 80) begin
      transfer.paddr  = RegDvfsTimeout;
      transfer.pwdata = {16'(pick(64)), 16'(pick(64))};
    end else if (choice < 85) begin
      transfer.paddr  = RegPeriod;
      transfer.pwdata = 32'(pick(4));
    end else if (choice < 88) begin
      transfer.paddr  = RegStatus;
    end else if (choice < 95) begin
      if (chance(3)) begin
        vf_base = VfResetBase - 20 + pick(30);
      end
      if (chance(85)) begin
        transfer.paddr  = RegVfShadow + addr_t'(4 * pick(VfWords));
        transfer.pwdata = vf_word(32'(transfer.paddr - RegVfShadow) / 4);
      end else begin
        transfer.paddr  = RegVfCfgShadow;
        transfer.pwdata = {10'd0, 6'(pick(16)), 8'(200 + pick(41)), 8'(pick(8))};
      end
    end else begin
      transfer.paddr  = core_reg(pick(NumCores), CoreDvfsStatus);
      transfer.pwrite = 1'b0;
    end
    return transfer;
  endfunction

  // --------------------------------------------------------------------------
  // Droop wrapper
  // --------------------------------------------------------------------------
  apb_t                         droop_apb;
  sensor_code_t [NumCores-1:0]  droop_code;
  int unsigned                  droop_level [NumCores];
  temp_t        [NumCores-1:0]  temp_code;
  logic         [NumCores-1:0]  temp_valid;
  logic         [NumCores-1:0]  droop_ratio_ack;
  logic                         droop_rail_ack;

  mvp_fv_droop_top #(
      .NUM_CORES(NumCores)
  ) u_droop (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .apb_psel_i   (droop_apb.psel),
      .apb_penable_i(droop_apb.penable),
      .apb_pwrite_i (droop_apb.pwrite),
      .apb_paddr_i  (droop_apb.paddr),
      .apb_pwdata_i (droop_apb.pwdata),
      .apb_pstrb_i  (droop_apb.pstrb),
      .apb_pprot_i  (3'd0),
      .droop_code_i (droop_code),
      .temp_code_i  (temp_code),
      .temp_valid_i (temp_valid),
      .snap_valid_i ('0),
      .snap_count_i ('0),
      .snap_last_i  ('0),
      .ratio_ack_i  (droop_ratio_ack),
      .rail_ack_i   (droop_rail_ack)
  );

  // Droop path alone, its configuration changed at random in any cycle
  sensor_code_t path_code;
  int unsigned  path_level;
  droop_cfg_t   path_cfg;
  logic         path_cfg_written;
  throttle_t    path_current;
  throttle_t    path_thermal;
  throttle_t    path_cap;
  logic [7:0]   path_dwell;
  logic         path_interval_start;
  logic [15:0]  path_interval_count;
  logic         path_clear_counts;
  logic         path_clear_residency;

  mvp_fv_droop_path u_droop_path (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .droop_code_i        (path_code),
      .cfg_i               (path_cfg),
      .cfg_written_i       (path_cfg_written),
      .interval_start_i    (path_interval_start),
      .interval_count_i    (path_interval_count),
      .current_level_i     (path_current),
      .thermal_level_i     (path_thermal),
      .cap_level_i         (path_cap),
      .dwell_i             (path_dwell),
      .clear_droop_counts_i(path_clear_counts),
      .clear_residency_i   (path_clear_residency)
  );

  // --------------------------------------------------------------------------
  // DVFS wrappers
  // --------------------------------------------------------------------------
  apb_t                   dvfs_apb;
  logic   [NumCores-1:0]  top_ratio_ack;
  logic                   top_rail_ack;
  logic                   top_rail_stale;
  vcode_t                 top_rail_stale_code;
  logic   [NumCores-1:0]  top_ratio_stale;
  ratio_t [NumCores-1:0]  top_ratio_stale_code;

  mvp_fv_dvfs_top #(
      .NUM_CORES(NumCores)
  ) u_dvfs_top (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .apb_psel_i        (dvfs_apb.psel),
      .apb_penable_i     (dvfs_apb.penable),
      .apb_pwrite_i      (dvfs_apb.pwrite),
      .apb_paddr_i       (dvfs_apb.paddr),
      .apb_pwdata_i      (dvfs_apb.pwdata),
      .apb_pstrb_i       (dvfs_apb.pstrb),
      .apb_pprot_i       (3'd0),
      .droop_code_i      ('1),
      .temp_code_i       ('0),
      .temp_valid_i      ('0),
      .snap_valid_i      ('0),
      .snap_count_i      ('0),
      .snap_last_i       ('0),
      .ratio_ack_i       (top_ratio_ack),
      .rail_ack_i        (top_rail_ack),
      .rail_stale_i      (top_rail_stale),
      .rail_stale_code_i (top_rail_stale_code),
      .ratio_stale_i     (top_ratio_stale),
      .ratio_stale_code_i(top_ratio_stale_code)
  );

  logic                   seq_boundary;
  logic                   seq_auto_mode;
  logic                   seq_cfg_written;
  logic                   seq_auto_mode_seen;
  logic   [15:0]          seq_reg_timeout;
  logic   [15:0]          seq_clk_timeout;
  logic                   seq_reg_fault;
  ratio_t [NumCores-1:0]  seq_sw_target;
  ratio_t [NumCores-1:0]  seq_sw_target_seen;
  target_set_t            seq_auto_target;
  logic                   seq_auto_target_valid;
  logic                   seq_shadow_write;
  vf_group_t              seq_shadow_data;
  logic                   seq_commit;
  logic   [NumCores-1:0]  seq_ratio_ack;
  logic                   seq_rail_ack;
  logic                   seq_rail_stale;
  vcode_t                 seq_rail_stale_code;
  logic   [NumCores-1:0]  seq_ratio_stale;
  ratio_t [NumCores-1:0]  seq_ratio_stale_code;

  mvp_fv_dvfs_seq #(
      .NUM_CORES (NumCores),
      .FREE_TABLE(1'b1)
  ) u_dvfs_seq (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .boundary_i         (seq_boundary),
      .auto_mode_i        (seq_auto_mode),
      .cfg_written_i      (seq_cfg_written),
      .reg_timeout_i      (seq_reg_timeout),
      .clk_timeout_i      (seq_clk_timeout),
      .reg_fault_i        (seq_reg_fault),
      .sw_target_i        (seq_sw_target),
      .auto_target_i      (seq_auto_target),
      .auto_target_valid_i(seq_auto_target_valid),
      .shadow_write_i     (seq_shadow_write),
      .shadow_data_i      (seq_shadow_data),
      .commit_i           (seq_commit),
      .rail_ack_i         (seq_rail_ack),
      .ratio_ack_i        (seq_ratio_ack),
      .rail_stale_i       (seq_rail_stale),
      .rail_stale_code_i  (seq_rail_stale_code),
      .ratio_stale_i      (seq_ratio_stale),
      .ratio_stale_code_i (seq_ratio_stale_code)
  );

  // Rising-table lemma on the sequencer wrapper's shadow table
  ratio_t lemma_low;
  ratio_t lemma_high;

  mvp_fv_rising u_rising (
      .clk_i  (clk),
      .codes_i(u_dvfs_seq.vf_shadow.codes),
      .low_i  (lemma_low),
      .high_i (lemma_high)
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // Handshake responder: the acknowledge follows the request after a random
  // delay in both directions
  function automatic logic respond(logic req, logic ack, int unsigned percent);
    if (req != ack && chance(percent)) begin
      return req;
    end
    return ack;
  endfunction

  // The ready flag is the one presented with the transfer now on the bus
  function automatic apb_t apb_step(apb_t present, logic pready, logic droop_traffic);
    apb_t next;
    next = present;
    if (present.psel && !present.penable) begin
      next.penable = 1'b1;
    end else if (present.psel && present.penable && pready) begin
      next.psel    = 1'b0;
      next.penable = 1'b0;
    end else if (!present.psel && chance(40)) begin
      next = droop_traffic ? droop_transfer() : dvfs_transfer();
    end
    return next;
  endfunction

  logic        directed;
  logic        directed_rose;
  logic        droop_pready;
  logic        dvfs_pready;
  int unsigned cycle;
  int unsigned trips_seen;
  int unsigned path_trips_seen;
  int unsigned throttle_trips_seen;
  int unsigned synced_cycles_top;
  int unsigned synced_cycles_seq;
  int unsigned rail_moves_top;
  int unsigned rail_moves_seq;
  int unsigned adoptions_seq;
  int unsigned adoptions_top;

  initial begin
    // A falling edge at time 1 applies the asynchronous reset before the
    // first clock edge
    rst_n                 = 1'b1;
    droop_apb             = '0;
    dvfs_apb              = '0;
    directed              = 1'b1;
    directed_rose         = 1'b0;
    droop_pready          = 1'b0;
    dvfs_pready           = 1'b0;
    droop_code            = '1;
    droop_level           = '{default: 0};
    temp_code             = '0;
    temp_valid            = '0;
    droop_ratio_ack       = '0;
    droop_rail_ack        = 1'b0;
    top_ratio_ack         = '0;
    top_rail_ack          = 1'b0;
    top_rail_stale        = 1'b1;
    top_rail_stale_code   = 8'd60;
    top_ratio_stale       = '1;
    top_ratio_stale_code  = {NumCores{6'd40}};
    seq_boundary          = 1'b0;
    seq_auto_mode         = 1'b0;
    seq_auto_mode_seen    = 1'b0;
    seq_cfg_written       = 1'b0;
    seq_reg_timeout       = 16'd40;
    seq_clk_timeout       = 16'd30;
    seq_reg_fault         = 1'b0;
    seq_sw_target         = {NumCores{BootRatio}};
    seq_sw_target_seen    = {NumCores{BootRatio}};
    seq_auto_target       = '0;
    seq_auto_target_valid = 1'b0;
    seq_shadow_write      = 1'b0;
    seq_shadow_data       = vf_reset_group();
    seq_commit            = 1'b0;
    seq_ratio_ack         = '0;
    seq_rail_ack          = 1'b0;
    seq_rail_stale        = 1'b1;
    seq_rail_stale_code   = 8'd250;
    seq_ratio_stale       = 2'b01;
    seq_ratio_stale_code  = {NumCores{6'd63}};
    lemma_low             = '0;
    lemma_high            = '0;
    path_code             = '1;
    path_level            = 0;
    path_cfg              = '0;
    path_cfg_written      = 1'b1;
    path_current          = '0;
    path_thermal          = '0;
    path_cap              = '0;
    path_dwell            = '0;
    path_interval_start   = 1'b0;
    path_interval_count   = '0;
    path_clear_counts     = 1'b0;
    path_clear_residency  = 1'b0;
    trips_seen            = 0;
    path_trips_seen       = 0;
    throttle_trips_seen   = 0;
    synced_cycles_top     = 0;
    synced_cycles_seq     = 0;
    rail_moves_top        = 0;
    rail_moves_seq        = 0;
    adoptions_seq         = 0;
    adoptions_top         = 0;
    #1 rst_n = 1'b0;

    for (cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      // Reset again now and then, since the lock holds until reset
      if (cycle % ResetPeriod == ResetCycles) begin
        rst_n = 1'b1;
      end else if (cycle % ResetPeriod == 0 && cycle != 0) begin
        rst_n = 1'b0;
      end
      #1;

      // Droop wrapper inputs
      droop_apb    = apb_step(droop_apb, droop_pready, 1'b1);
      droop_pready = u_droop.apb_pready;
      for (int unsigned core = 0; core < NumCores; core++) begin
        if (chance(5)) begin
          droop_level[core] = pick(SensorW + 1);
        end else if (chance(50)) begin
          droop_level[core] = droop_level[core] == 0 ? 1 : droop_level[core] - 1 + pick(3);
        end
        droop_code[core] = droop_sample(droop_level[core]);
        temp_valid[core] = chance(2);
        temp_code[core]  = temp_t'(100 + pick(100));
      end
      droop_rail_ack = respond(u_droop.rail_req, droop_rail_ack, 50);
      for (int unsigned core = 0; core < NumCores; core++) begin
        droop_ratio_ack[core] = respond(u_droop.ratio_req[core], droop_ratio_ack[core], 50);
      end

      // Droop path inputs
      if (chance(5)) begin
        path_level = pick(SensorW + 1);
      end else if (chance(50)) begin
        path_level = path_level == 0 ? 1 : path_level - 1 + pick(3);
      end
      path_code = droop_sample(path_level);
      // Strobe with every change, after each reset and now and then alone
      path_cfg_written = chance(20) || cycle % ResetPeriod == ResetCycles;
      if (chance(3)) begin
        path_cfg = droop_cfg_t'(next_random());
        path_cfg.release_time = 8'(pick(4));
        path_cfg_written = 1'b1;
      end
      path_current         = chance(90) ? '0 : throttle_t'(pick(8));
      path_thermal         = chance(90) ? '0 : throttle_t'(pick(8));
      path_cap             = chance(90) ? '0 : throttle_t'(pick(8));
      path_dwell           = 8'(pick(8));
      path_interval_start  = chance(1);
      path_interval_count  = 16'(cycle / 100);
      path_clear_counts    = chance(1);
      path_clear_residency = chance(1);

      lemma_low  = ratio_t'(pick(NumRatios));
      lemma_high = ratio_t'(pick(NumRatios));

      // Top-level DVFS wrapper inputs
      dvfs_apb    = apb_step(dvfs_apb, dvfs_pready, 1'b0);
      dvfs_pready = u_dvfs_top.apb_pready;
      top_rail_ack = respond(u_dvfs_top.rail_req, top_rail_ack, 20);
      for (int unsigned core = 0; core < NumCores; core++) begin
        top_ratio_ack[core] = respond(u_dvfs_top.ratio_req[core], top_ratio_ack[core], 30);
      end

      // Sequencer wrapper inputs. The run starts with one directed rise and
      // fall of core 0 and the rail with prompt acknowledges, whose length is
      // a depth at which a bounded proof covers both.
      if (directed) begin
        if (u_dvfs_seq.synced && u_dvfs_seq.ratio_level[0] == DirectedRatio) begin
          directed_rose = 1'b1;
        end
        if (directed_rose && u_dvfs_seq.rail_level == BootVcode) begin
          directed = 1'b0;
          $display("tb_formal: sequencer rail rise and fall done in cycle %0d after reset",
                   cycle - ResetCycles);
        end
        seq_sw_target[0] = u_dvfs_seq.synced && !directed_rose ? DirectedRatio : BootRatio;
        seq_rail_ack     = respond(u_dvfs_seq.rail_req, seq_rail_ack, 100);
        for (int unsigned core = 0; core < NumCores; core++) begin
          seq_ratio_ack[core] = respond(u_dvfs_seq.ratio_req[core], seq_ratio_ack[core], 100);
        end
      end else begin
        seq_boundary          = chance(1);
        seq_auto_mode         = chance(1) ? !seq_auto_mode : seq_auto_mode;
        seq_auto_target_valid = chance(2);
        for (int unsigned core = 0; core < MaxCores; core++) begin
          seq_auto_target.ratio[core] = ratio_t'(pick(NumRatios));
        end
        if (chance(2)) begin
          seq_sw_target[pick(NumCores)] = ratio_t'(pick(NumRatios));
        end
        if (chance(1)) begin
          seq_reg_fault = !seq_reg_fault && chance(20);
        end
        seq_shadow_write = chance(1);
        if (seq_shadow_write) begin
          seq_shadow_data = random_group();
        end
        seq_commit   = chance(2);
        seq_rail_ack = respond(u_dvfs_seq.rail_req, seq_rail_ack, 25);
        for (int unsigned core = 0; core < NumCores; core++) begin
          seq_ratio_ack[core] = respond(u_dvfs_seq.ratio_req[core], seq_ratio_ack[core], 35);
        end
      end

      // The write strobe marks every cycle that shows a new CORE_REQ or CTRL
      // value, and a write of an unchanged value every 16 cycles
      seq_cfg_written = (seq_sw_target != seq_sw_target_seen)
          || (seq_auto_mode != seq_auto_mode_seen) || (cycle % 16 == 5);
      seq_sw_target_seen = seq_sw_target;
      seq_auto_mode_seen = seq_auto_mode;

      // Exercise counts
      @(posedge clk);
      for (int unsigned core = 0; core < NumCores; core++) begin
        if (u_droop.expect_stretch_q[core][2]) trips_seen++;
        if (u_droop.expect_level_q[core][2] != '0) throttle_trips_seen++;
      end
      if (u_droop_path.expect_stretch_q[2]) path_trips_seen++;
      if (u_dvfs_top.synced) synced_cycles_top++;
      if (u_dvfs_seq.synced) synced_cycles_seq++;
      if (u_dvfs_top.synced && u_dvfs_top.rail_ack_rise) rail_moves_top++;
      if (u_dvfs_seq.synced && u_dvfs_seq.rail_ack_rise) rail_moves_seq++;
      if (u_dvfs_top.u_dut.vf_adopt && u_dvfs_top.vf_shadow != u_dvfs_top.vf_active) begin
        adoptions_top++;
      end
      if (u_dvfs_seq.vf_adopt && u_dvfs_seq.vf_pending_q
          && u_dvfs_seq.vf_shadow_q != u_dvfs_seq.vf_active_q) begin
        adoptions_seq++;
      end
    end

    $display("tb_formal: %0d cycles, %0d trip samples, %0d level-two samples",
             RunCycles, trips_seen, throttle_trips_seen);
    $display("tb_formal: droop path %0d trip samples", path_trips_seen);
    $display("tb_formal: top %0d synced cycles, %0d rail moves, %0d table changes",
             synced_cycles_top, rail_moves_top, adoptions_top);
    $display("tb_formal: sequencer %0d synced cycles, %0d rail moves, %0d table changes",
             synced_cycles_seq, rail_moves_seq, adoptions_seq);
    if (directed || trips_seen == 0 || path_trips_seen == 0 || throttle_trips_seen == 0 || rail_moves_top == 0
        || rail_moves_seq == 0 || adoptions_seq == 0 || adoptions_top == 0) begin
      $fatal(1, "tb_formal: a property was never exercised");
    end
    $display("tb_formal: PASS");
    $finish;
  end

endmodule
