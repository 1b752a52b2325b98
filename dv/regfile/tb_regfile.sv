// ============================================================================
// tb_regfile.sv : unit testbench of mvp_regfile
// ============================================================================

module tb_regfile;
  import mvp_pkg::*;
  import tb_regfile_model_pkg::*;

  parameter int unsigned NUM_CORES = 16;
  parameter bit CURRENT_LIMIT_EN = 1'b1;
  parameter bit RESIDENCY_EN = 1'b1;
  parameter bit CORE_RAIL_EN = 1'b1;

  // Reset HEADROOM of the V/F group, zero without per-core rails
  localparam logic [7:0] Headroom = CORE_RAIL_EN ? 8'd8 : 8'd0;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk;
  logic rst_n;

  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  addr_t apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  logic boundary;
  logic [7:0] period_index;
  logic [15:0] interval_count;
  pcu_cfg_t cfg;
  core_cfg_t [NUM_CORES-1:0] core_cfg;
  logic [NUM_CORES-1:0] droop_written;
  logic dvfs_written;
  vf_group_t vf_shadow;
  vf_group_t vf_active;
  logic vf_pending;
  logic vf_adopt;
  weights_t weights;
  limit_group_t limits;
  status_t status_set;
  status_t status;
  sensor_flags_t [NUM_CORES-1:0] sensor_flags_set;
  sensor_status_t [NUM_CORES-1:0] sensor_status;
  core_dvfs_t [NUM_CORES-1:0] core_dvfs;
  rail_dvfs_t rail_dvfs;
  throttle_status_t [NUM_CORES-1:0] throttle_status;
  arb_counters_t [NUM_CORES-1:0] counters;
  core_thermal_t [NUM_CORES-1:0] core_thermal;
  snap_status_t [NUM_CORES-1:0] snap_status;
  core_result_t [NUM_CORES-1:0] core_result;
  ratio_t [NUM_CORES-1:0] alloc_ratio;
  pkg_result_t pkg_result;
  core_vreg_t [NUM_CORES-1:0] core_vreg;
  logic [NUM_CORES-1:0] vreg_fault_set;
  logic [NUM_CORES-1:0] vreg_fault;
  logic leak_written;
  logic irq;

  mvp_regfile #(
      .NUM_CORES       (NUM_CORES),
      .CURRENT_LIMIT_EN(CURRENT_LIMIT_EN),
      .RESIDENCY_EN    (RESIDENCY_EN),
      .CORE_RAIL_EN    (CORE_RAIL_EN)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .apb_psel_i        (apb_psel),
      .apb_penable_i     (apb_penable),
      .apb_pwrite_i      (apb_pwrite),
      .apb_paddr_i       (apb_paddr),
      .apb_pwdata_i      (apb_pwdata),
      .apb_pstrb_i       (apb_pstrb),
      .apb_prdata_o      (apb_prdata),
      .apb_pready_o      (apb_pready),
      .apb_pslverr_o     (apb_pslverr),
      .boundary_i        (boundary),
      .period_index_i    (period_index),
      .interval_count_i  (interval_count),
      .cfg_o             (cfg),
      .core_cfg_o        (core_cfg),
      .droop_written_o   (droop_written),
      .dvfs_written_o    (dvfs_written),
      .vf_shadow_o       (vf_shadow),
      .vf_active_o       (vf_active),
      .vf_pending_o      (vf_pending),
      .vf_adopt_i        (vf_adopt),
      .weights_o         (weights),
      .limits_o          (limits),
      .status_set_i      (status_set),
      .status_o          (status),
      .sensor_flags_set_i(sensor_flags_set),
      .sensor_status_i   (sensor_status),
      .core_dvfs_i       (core_dvfs),
      .rail_dvfs_i       (rail_dvfs),
      .throttle_status_i (throttle_status),
      .counters_i        (counters),
      .core_thermal_i    (core_thermal),
      .snap_status_i     (snap_status),
      .core_result_i     (core_result),
      .alloc_ratio_i     (alloc_ratio),
      .pkg_result_i      (pkg_result),
      .core_vreg_i       (core_vreg),
      .vreg_fault_set_i  (vreg_fault_set),
      .vreg_fault_o      (vreg_fault),
      .leak_written_o    (leak_written),
      .irq_o             (irq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  regfile_model #(NUM_CORES, CURRENT_LIMIT_EN, RESIDENCY_EN, CORE_RAIL_EN) m;

  // ==========================================================================
  // Input patterns, kept as register words and driven into the port fields
  // ==========================================================================
  logic [31:0] core_ro[Cores][32];
  logic [31:0] glob_ro[Words];
  logic [63:0] energy_in;
  logic [31:0] junk_in;
  logic [31:0] junk_factor_in;
  logic [1:0] flags_set_in[Cores];

  always_comb begin
    for (int c = 0; c < int'(NUM_CORES); c++) begin
      sensor_status[c].code = core_ro[c][OSensorStatus/4][5:0];
      sensor_status[c].winmin = core_ro[c][OSensorStatus/4][13:8];
      sensor_status[c].trip.l1 = core_ro[c][OSensorStatus/4][16];
      sensor_status[c].trip.l2 = core_ro[c][OSensorStatus/4][17];
      core_dvfs[c].ack = core_ro[c][ODvfsStatus/4][5:0];
      core_dvfs[c].req = core_ro[c][ODvfsStatus/4][13:8];
      core_dvfs[c].target = core_ro[c][ODvfsStatus/4][21:16];
      core_dvfs[c].pending = core_ro[c][ODvfsStatus/4][24];
      core_dvfs[c].timed_out = core_ro[c][ODvfsStatus/4][25];
      throttle_status[c].level = core_ro[c][OThrottleStatus/4][2:0];
      throttle_status[c].cause = cause_e'(core_ro[c][OThrottleStatus/4][6:4]);
      throttle_status[c].stretch = core_ro[c][OThrottleStatus/4][8];
      counters[c].droop_l1 = core_ro[c][ODroopCount1/4];
      counters[c].droop_l2 = core_ro[c][ODroopCount2/4];
      counters[c].residency[0] = core_ro[c][OResDroop/4];
      counters[c].residency[1] = core_ro[c][OResCurrent/4];
      counters[c].residency[2] = core_ro[c][OResThermal/4];
      counters[c].residency[3] = core_ro[c][OResCap/4];
      core_thermal[c].temp = core_ro[c][OTempStatus/4][11:0];
      core_thermal[c].hot = core_ro[c][OTempStatus/4][16];
      core_thermal[c].critical = core_ro[c][OTempStatus/4][17];
      core_thermal[c].invalid_count = core_ro[c][OTempStatus/4][31:24];
      snap_status[c].stale = core_ro[c][OSnapStatus/4][0];
      snap_status[c].stale_count = core_ro[c][OSnapStatus/4][15:8];
      core_result[c].act_sum = {core_ro[c][OActSumHi/4][0], core_ro[c][OActSumLo/4]};
      core_result[c].dyn_power = core_ro[c][ODynPower/4][19:0];
      core_result[c].leak_power = core_ro[c][OLeakPower/4][19:0];
      core_result[c].current = core_ro[c][OCurrent/4][19:0];
      core_result[c].temp_factor = junk_factor_in[19:0] ^ 20'(c);
      core_result[c].stale = junk_in[c];
      core_result[c].ratio = junk_in[c+6+:6];
      alloc_ratio[c] = core_ro[c][OAllocStatus/4][5:0];
      sensor_flags_set[c].all_ones = flags_set_in[c][0];
      sensor_flags_set[c].all_zeros = flags_set_in[c][1];
      core_vreg[c].ack = core_ro[c][OVregStatus/4][7:0];
      core_vreg[c].req = core_ro[c][OVregStatus/4][15:8];
      core_vreg[c].target = core_ro[c][OVregStatus/4][23:16];
      core_vreg[c].pending = core_ro[c][OVregStatus/4][24];
      core_vreg[c].timed_out = core_ro[c][OVregStatus/4][25];
    end
    rail_dvfs.ack = glob_ro[ARailStatus/4][7:0];
    rail_dvfs.req = glob_ro[ARailStatus/4][15:8];
    rail_dvfs.target = glob_ro[ARailStatus/4][23:16];
    rail_dvfs.pending = glob_ro[ARailStatus/4][24];
    rail_dvfs.boot_done = glob_ro[ARailStatus/4][25];
    rail_dvfs.adopting = glob_ro[ARailStatus/4][26];
    pkg_result.pkg_power = glob_ro[APkgPower/4][19:0];
    pkg_result.pkg_current = glob_ro[APkgCurrent/4][19:0];
    pkg_result.short_avg = glob_ro[AShortAvg/4][19:0];
    pkg_result.long_avg = glob_ro[ALongAvg/4][19:0];
    pkg_result.energy = energy_in;
    pkg_result.budget = glob_ro[ABudget/4][19:0];
    pkg_result.granted_sum = glob_ro[AGrantedSum/4][19:0];
    pkg_result.min_feasible = glob_ro[AMinFeasible/4][19:0];
    pkg_result.cap_level = glob_ro[ACapStatus/4][2:0];
    pkg_result.limiting_loop = glob_ro[ACapStatus/4][5:4];
    pkg_result.current_throttle = glob_ro[ACapStatus/4][8];
    pkg_result.max_temp = glob_ro[AMaxTemp/4][11:0];
    pkg_result.busy_end = glob_ro[AIntervalStatus/4][9:0];
  end

  task automatic randomize_inputs();
    for (int c = 0; c < int'(Cores); c++) begin
      for (int w = 0; w < 32; w++) begin
        core_ro[c][w] = $urandom();
      end
    end
    for (int w = 0; w < int'(Words); w++) glob_ro[w] = $urandom();
    energy_in = {$urandom(), $urandom()};
    junk_in = $urandom();
    junk_factor_in = $urandom();
    period_index = 8'($urandom());
    interval_count = 16'($urandom());
  endtask

  // Input word behind a read-only register
  function automatic logic [31:0] ro_source(int unsigned addr);
    if (addr >= ACoreBase && addr < 4096) begin
      return core_ro[(addr-ACoreBase)/ACoreStride][((addr-ACoreBase)%ACoreStride)/4];
    end
    if (addr == ATime) return {interval_count, 8'h00, period_index};
    if (addr == AEnergyLo) return energy_in[31:0];
    return glob_ro[(addr/4)%Words];
  endfunction

  // ==========================================================================
  // Checking
  // ==========================================================================
  int errors;
  int checks;

  function automatic void chk(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("[%0t] ERROR: %s", $time, what);
    end
  endfunction

  task automatic check_outputs(string where);
    m.check_outputs(where, cfg, core_cfg, vf_shadow, vf_active, vf_pending, weights, limits,
                    status, vreg_fault);
  endtask

  // ==========================================================================
  // Cycle monitor
  // ==========================================================================
  // Samples every signal at the end of its cycle: protocol timing, clear
  // pulses, and outputs that change without a write or a hardware event
  int unsigned cyc;
  int unsigned clear_droop_cycles[$];
  int unsigned clear_res_cycles[$];
  bit mon_valid;
  pcu_cfg_t prev_cfg;
  core_cfg_t [NUM_CORES-1:0] prev_core_cfg;
  logic [2*$bits(vf_group_t)+$bits(weights_t)+$bits(limit_group_t)-1:0] prev_groups;
  status_t prev_status;
  logic [31:0] prev_prdata;
  bit prev_write;
  bit prev_event;
  bit prev_read_first;
  bit prev_status_event;
  bit read_waiting;
  int unsigned boundary_cycle;
  bit held_read;
  int unsigned adopt_cycle;
  logic [NUM_CORES-1:0] prev_droop_write;
  int unsigned droop_strobes;
  int unsigned droop_refusals;
  logic prev_dvfs_write;
  int unsigned dvfs_strobes;
  int unsigned dvfs_refusals;
  logic prev_leak_write;
  int unsigned leak_strobes;
  int unsigned leak_refusals;
  logic [NUM_CORES-1:0] prev_vreg_fault;
  bit prev_vreg_event;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_valid <= 0;
      read_waiting <= 0;
    end else begin
      pcu_cfg_t cfg_masked;
      cfg_masked = cfg;
      cfg_masked.clear_droop_counts = 1'b0;
      cfg_masked.clear_residency = 1'b0;
      if (cfg.clear_droop_counts) clear_droop_cycles.push_back(cyc);
      if (boundary) boundary_cycle <= cyc;
      if (vf_adopt) adopt_cycle <= cyc;
      if (cfg.clear_residency) clear_res_cycles.push_back(cyc);

      if (apb_psel && apb_penable && !apb_pwrite && !held_read) begin
        chk(apb_pready == read_waiting, $sformatf(
            "cycle %0d: read ready %b in access cycle %0d", cyc, apb_pready, read_waiting ? 2 : 1));
      end
      if (apb_psel && apb_penable && apb_pwrite) begin
        chk(apb_pready, $sformatf("cycle %0d: write not ready in its access cycle", cyc));
      end
      chk(!apb_pready || (apb_psel && apb_penable), $sformatf("cycle %0d: ready outside access", cyc
          ));
      chk(!apb_pslverr || apb_pready, $sformatf("cycle %0d: error without ready", cyc));
      read_waiting <= apb_psel && apb_penable && !apb_pwrite && !apb_pready;

      // Droop strobe in the cycle after an accepted DROOP_CFG or DROOP_CAL
      // write of its core, and in the first cycle after reset
      for (int c = 0; c < int'(NUM_CORES); c++) begin
        logic exp_written;
        logic droop_access;
        exp_written = !mon_valid || prev_droop_write[c];
        chk(droop_written[c] == exp_written, $sformatf(
            "cycle %0d: droop_written_o[%0d] %b, expected %b", cyc, c, droop_written[c],
            exp_written));
        droop_access = apb_psel && apb_penable && apb_pwrite && apb_pready &&
            (apb_paddr == addr_t'(core_addr(c, ODroopCfg)) ||
             apb_paddr == addr_t'(core_addr(c, ODroopCal)));
        prev_droop_write[c] <= droop_access && !apb_pslverr;
        if (droop_access && !apb_pslverr) droop_strobes++;
        if (droop_access && apb_pslverr) droop_refusals++;
      end

      // Sequencer strobe in the cycle after an accepted CTRL or CORE_REQ
      // write of any core, and in the first cycle after reset
      begin
        logic exp_written;
        logic dvfs_access;
        exp_written = !mon_valid || prev_dvfs_write;
        chk(dvfs_written == exp_written, $sformatf(
            "cycle %0d: dvfs_written_o %b, expected %b", cyc, dvfs_written, exp_written));
        dvfs_access = apb_paddr == addr_t'(ACtrl);
        for (int c = 0; c < int'(NUM_CORES); c++) begin
          dvfs_access |= apb_paddr == addr_t'(core_addr(c, OCoreReq));
        end
        dvfs_access &= apb_psel && apb_penable && apb_pwrite && apb_pready;
        prev_dvfs_write <= dvfs_access && !apb_pslverr;
        if (dvfs_access && !apb_pslverr) dvfs_strobes++;
        if (dvfs_access && apb_pslverr) dvfs_refusals++;
      end

      // Leakage strobe in the cycle after an accepted LEAK_COEF or LEAK_REF
      // write, with per-core rails only
      begin
        logic exp_written;
        logic leak_access;
        exp_written = CORE_RAIL_EN && mon_valid && prev_leak_write;
        chk(leak_written == exp_written, $sformatf(
            "cycle %0d: leak_written_o %b, expected %b", cyc, leak_written, exp_written));
        leak_access = (apb_paddr == addr_t'(ALeakCoef) || apb_paddr == addr_t'(ALeakRef)) &&
            apb_psel && apb_penable && apb_pwrite && apb_pready;
        prev_leak_write <= leak_access && !apb_pslverr;
        if (leak_access && !apb_pslverr) leak_strobes++;
        if (leak_access && apb_pslverr) leak_refusals++;
      end

      if (mon_valid) begin
        if (vreg_fault != prev_vreg_fault) begin
          chk(prev_write || prev_vreg_event, $sformatf(
              "cycle %0d: vreg_fault_o changed without a cause", cyc));
        end
        if (cfg_masked != prev_cfg || core_cfg != prev_core_cfg) begin
          chk(prev_write, $sformatf("cycle %0d: configuration changed without a write", cyc));
        end
        if ({vf_shadow, vf_active, weights, limits} != prev_groups) begin
          chk(prev_write || prev_event, $sformatf("cycle %0d: group changed without a cause", cyc));
        end
        if (status != prev_status) begin
          chk(prev_write || prev_status_event, $sformatf(
              "cycle %0d: status changed without a cause", cyc));
        end
        if (apb_prdata != prev_prdata) begin
          chk(prev_read_first, $sformatf("cycle %0d: read data changed without a read", cyc));
        end
      end
      mon_valid <= 1;
      prev_cfg <= cfg_masked;
      prev_core_cfg <= core_cfg;
      prev_groups <= {vf_shadow, vf_active, weights, limits};
      prev_status <= status;
      prev_vreg_fault <= vreg_fault;
      prev_vreg_event <= (|vreg_fault_set);
      prev_prdata <= apb_prdata;
      prev_write <= apb_psel && apb_penable && apb_pwrite && apb_pready && !apb_pslverr;
      prev_event <= boundary || vf_adopt;
      prev_status_event <= (|status_set);
      prev_read_first <= apb_psel && apb_penable && !apb_pwrite && !apb_pready;
    end
    cyc <= cyc + 1;
  end

  // ==========================================================================
  // Clock-gate sampling
  // ==========================================================================
  logic [7:0] gate_count_q;
  logic [7:0] plain_copy_q;
  logic [7:0] gated_copy_q;
  logic gate_en;
  logic gated_clk;
  bit gate_run;
  int gate_checks;
  int gate_loads;
  int gate_errors;

  mvp_clock_gate u_sample_gate (
      .clk_i    (clk),
      .en_i     (gate_en),
      .test_en_i(1'b0),
      .clk_o    (gated_clk)
  );

  initial begin
    gate_count_q = '0;
    plain_copy_q = '0;
    gated_copy_q = '0;
    gate_en = 1'b0;
    gate_run = 0;
    gate_checks = 0;
    gate_loads = 0;
    gate_errors = 0;
  end

  always @(posedge clk) begin
    gate_count_q <= gate_count_q + 8'd1;
    if (gate_en) plain_copy_q <= gate_count_q;
  end

  always @(posedge gated_clk) gated_copy_q <= gate_count_q;

  initial begin
    forever begin
      @(negedge clk);
      if (gate_run) begin
        gate_checks++;
        if (gate_en) gate_loads++;
        if (gated_copy_q != plain_copy_q) gate_errors++;
      end
      gate_en = gate_run && ($urandom_range(0, 2) != 0);
    end
  end

  // ==========================================================================
  // APB master
  // ==========================================================================
  // One driver process serves every access and checks it against the model;
  // callers post a request and wait. Setup is at the next falling edge (or at
  // once), and the bus is released just after the completing rising edge.
  bit req_pending;
  bit req_write;
  bit req_check;
  int unsigned req_addr;
  logic [31:0] req_wdata;
  logic [3:0] req_strb;
  bit req_now;
  logic [31:0] rsp_rdata;
  bit rsp_err;
  int unsigned access_cycle;

  initial begin : apb_driver
    req_pending = 0;
    forever begin
      int waits;
      logic [31:0] exp_data;
      bit exp_err;
      wait (req_pending);
      exp_data = '0;
      exp_err  = 0;
      if (req_check) begin
        if (req_write) exp_err = m.write(req_addr, req_wdata, req_strb);
        else m.read(req_addr, ro_source(req_addr), exp_data, exp_err);
      end
      if (!req_now) @(negedge clk);
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = req_write;
      apb_paddr = addr_t'(req_addr);
      apb_pwdata = req_write ? req_wdata : 32'($urandom());
      apb_pstrb = req_write ? req_strb : 4'h0;
      @(negedge clk);
      apb_penable = 1'b1;
      access_cycle = cyc;
      waits = 0;
      #1;
      while (!apb_pready && waits < 4) begin
        @(negedge clk);
        #1;
        waits++;
      end
      chk(waits == (req_write ? 0 : 1), $sformatf(
          "%s %h: %0d wait states", req_write ? "write" : "read", req_addr, waits));
      rsp_rdata = apb_prdata;
      rsp_err   = apb_pslverr;
      if (req_check && req_write) begin
        chk(rsp_err == exp_err, $sformatf(
            "write %h = %h strobe %h: error %b, expected %b",
            req_addr,
            req_wdata,
            req_strb,
            rsp_err,
            exp_err
            ));
      end
      if (req_check && !req_write) begin
        if (req_addr == AEnergyLo && !rsp_err) m.energy_hi = energy_in[63:32];
        chk(rsp_err == exp_err && rsp_rdata == exp_data, $sformatf(
            "read %h: %h error %b, expected %h error %b",
            req_addr,
            rsp_rdata,
            rsp_err,
            exp_data,
            exp_err
            ));
      end
      @(posedge clk);
      #1;
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      req_pending = 0;
    end
  end

  task automatic apb_xfer(input bit write, input bit check, input int unsigned addr,
                          input logic [31:0] wdata, input logic [3:0] strb, input bit now);
    req_write = write;
    req_check = check;
    req_addr = addr;
    req_wdata = wdata;
    req_strb = strb;
    req_now = now;
    req_pending = 1;
    wait (!req_pending);
  endtask

  // Accesses left to the caller to check
  task automatic raw_read(input int unsigned addr, output logic [31:0] data, output bit err);
    apb_xfer(1'b0, 1'b0, addr, '0, 4'h0, 1'b0);
    data = rsp_rdata;
    err  = rsp_err;
  endtask

  // Accesses checked against the model
  task automatic wr(input int unsigned addr, input logic [31:0] data, input logic [3:0] strb = 4'hF,
                    input bit now = 0);
    apb_xfer(1'b1, 1'b1, addr, data, strb, now);
  endtask

  task automatic rd(input int unsigned addr, input bit now = 0);
    apb_xfer(1'b0, 1'b1, addr, '0, 4'h0, now);
  endtask

  // Every word of the address space
  task automatic read_all();
    for (int unsigned addr = 0; addr < 4096; addr += 4) rd(addr);
  endtask

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  // One-cycle pulse starting at the n-th falling edge from now
  task automatic boundary_at(int n);
    repeat (n) @(negedge clk);
    boundary = 1'b1;
    @(negedge clk);
    boundary = 1'b0;
  endtask

  task automatic adopt_at(int n);
    repeat (n) @(negedge clk);
    vf_adopt = 1'b1;
    @(negedge clk);
    vf_adopt = 1'b0;
  endtask

  task automatic status_at(int n, status_t bits);
    repeat (n) @(negedge clk);
    status_set = bits;
    @(negedge clk);
    status_set = '0;
  endtask

  task automatic vreg_fault_at(int n, logic [NUM_CORES-1:0] bits);
    repeat (n) @(negedge clk);
    vreg_fault_set = bits;
    @(negedge clk);
    vreg_fault_set = '0;
  endtask

  task automatic pulse_boundary();
    boundary_at(1);
    m.boundary();
  endtask

  task automatic pulse_adopt();
    adopt_at(1);
    m.adopt();
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    #1;
    chk(!apb_pready && !irq, "outputs low in reset");
    repeat (3) @(negedge clk);
    m.reset();
    rst_n = 1'b1;
  endtask

  // Random full write of every RW register
  task automatic write_all_rw(bit invert);
    for (int unsigned addr = 0; addr < 4096; addr += 4) begin
      if (m.kind[addr/4] == KRw && addr != ACtrl) begin
        logic [31:0] data;
        data = $urandom();
        wr(addr, invert ? ~data : data);
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_reset_values();
    read_all();
    for (int unsigned addr = 1; addr < 4096; addr += 97) begin
      if (addr % 4 != 0) rd(addr);
    end
    check_outputs("reset");
  endtask

  task automatic test_rw_readback();
    write_all_rw(0);
    read_all();
    check_outputs("random pattern");
    write_all_rw(1);
    read_all();
    check_outputs("inverted pattern");
    wr(ACtrl, 32'hFFFF_FFFE);
    rd(ACtrl);
    wr(ACtrl, 32'h0);
    rd(ACtrl);
    check_outputs("CTRL");
  endtask

  task automatic test_write_errors();
    // Read-only and unmapped words take a write; a full sweep afterwards
    // shows that nothing changed
    for (int unsigned addr = 0; addr < 4096; addr += 4) begin
      if (m.kind[addr/4] inside {KNone, KRo}) wr(addr, $urandom());
    end
    for (int unsigned addr = 2; addr < 4096; addr += 251) begin
      if (addr % 4 != 0) wr(addr, $urandom());
    end

    // Partial strobes on every access type, including removed registers,
    // with status bits set so that a wrongly accepted clear shows
    status_at(1, '1);
    m.status_set('1);
    @(negedge clk);
    flags_set_in[0] = 2'b11;
    @(negedge clk);
    flags_set_in[0] = 2'b00;
    m.flags[0] = 2'b11;
    for (int strb = 0; strb < 15; strb++) begin
      wr(APeriod, $urandom(), 4'(strb));
      wr(AStatus, '1, 4'(strb));
      wr(ACommit, '1, 4'(strb));
      wr(AClear, '1, 4'(strb));
      wr(AWeightShadow + 4 * 5, $urandom(), 4'(strb));
      wr(core_addr(NUM_CORES - 1, OCoreReq), $urandom(), 4'(strb));
      wr(core_addr(0, ODroopCfg), $urandom(), 4'(strb));
      wr(core_addr(NUM_CORES - 1, ODroopCal), $urandom(), 4'(strb));
      wr(core_addr(0, OSensorFlags), '1, 4'(strb));
      wr(ALimShadow + 4 * 3, $urandom(), 4'(strb));
      wr(core_addr(0, OResCurrent), $urandom(), 4'(strb));
    end
    idle(2);
    chk(clear_droop_cycles.size() == 0 && clear_res_cycles.size() == 0,
        "no clear pulse from failed writes");
    read_all();
    check_outputs("after failed writes");
  endtask

  task automatic test_removed();
    // Inputs of removed features carry patterns, so reading zero is the
    // register's own doing
    glob_ro[APkgCurrent/4] = '1;
    glob_ro[ACapStatus/4]  = '1;
    for (int c = 0; c < int'(NUM_CORES); c++) begin
      core_ro[c][OResDroop/4]   = 32'hDEAD_0000 | c;
      core_ro[c][OResCurrent/4] = 32'hBEEF_0000 | c;
    end
    rd(APkgCurrent);
    rd(ACapStatus);
    rd(AId);
    for (int c = 0; c < int'(NUM_CORES); c++) begin
      for (int unsigned offset = OResDroop; offset <= OResCap; offset += 4) begin
        wr(core_addr(c, offset), $urandom());
        rd(core_addr(c, offset));
      end
    end
    wr(APkgCurrent, $urandom());
    rd(APkgCurrent);
    for (int i = 0; i < 12; i++) begin
      wr(ALimShadow + 4 * i, $urandom());
      wr(ALimActive + 4 * i, $urandom());
    end
    for (int i = 0; i < 12; i++) begin
      rd(ALimShadow + 4 * i);
      rd(ALimActive + 4 * i);
    end

    // Status and interrupt-enable bit of the current throttle
    wr(AIrqEn, '1);
    rd(AIrqEn);
    status_at(1, '1);
    m.status = m.status | m.status_bits();
    idle(1);
    rd(AStatus);
    wr(AStatus, '1);
    rd(AStatus);
    wr(AIrqEn, '0);

    // Per-core rails: core regulator state, currents, timeout and faults
    for (int c = 0; c < int'(NUM_CORES); c++) begin
      core_ro[c][OVregStatus/4] = 32'h03FF_FFFF;
      core_ro[c][OCurrent/4] = 32'h000F_FFFF;
      wr(core_addr(c, OVregStatus), $urandom());
      wr(core_addr(c, OCurrent), $urandom());
      rd(core_addr(c, OVregStatus));
      rd(core_addr(c, OCurrent));
    end
    wr(AVregTimeout, 32'h0000_1234);
    rd(AVregTimeout);
    vreg_fault_at(1, '1);
    m.vreg_fault_set('1);
    idle(1);
    rd(AVregFault);
    wr(AVregFault, '1);
    rd(AVregFault);
    wr(AVregTimeout, 32'h0000_2000);
    check_outputs("removed registers");
  endtask

  task automatic test_ro_inputs();
    for (int pass = 0; pass < 2; pass++) begin
      randomize_inputs();
      for (int c = 0; c < int'(Cores); c++) begin
        for (int unsigned offset = 'h10; offset <= OCurrent; offset += 4) begin
          if (offset != OSensorFlags) rd(core_addr(c, offset));
        end
      end
      for (int unsigned addr = 0; addr < 'h100; addr += 4) rd(addr);
    end

    // A read returns the value of its first access cycle
    begin
      logic [31:0] data;
      logic [31:0] exp_data;
      bit err;
      bit exp_err;
      m.read(core_addr(1, ODroopCount1), ro_source(core_addr(1, ODroopCount1)), exp_data, exp_err);
      fork
        raw_read(core_addr(1, ODroopCount1), data, err);
        begin
          // Counter steps at the end of the first access cycle
          repeat (2) @(negedge clk);
          @(posedge clk);
          #1;
          core_ro[1][ODroopCount1/4] = core_ro[1][ODroopCount1/4] + 1;
        end
      join
      chk(data == exp_data && !err, $sformatf("counter read returns %h, expected %h", data, exp_data
          ));
      rd(core_addr(1, ODroopCount1));
    end
  endtask

  task automatic test_energy();
    energy_in = 64'h1234_5678_9ABC_DEF0;
    rd(AEnergyLo);
    energy_in = 64'hFEDC_BA98_7654_3210;
    rd(AEnergyHi);
    rd(AEnergyHi);
    chk(m.energy_hi == 32'h1234_5678, "ENERGY_HI model holds the captured half");
    rd(AEnergyLo);
    rd(AEnergyHi);
    wr(AEnergyHi, '1);
    rd(AEnergyHi);
  endtask

  task automatic test_w1c();
    status_t set_bits;
    // Hardware sets, software clears part of them
    set_bits = status_t'($urandom());
    status_at(1, set_bits);
    m.status = m.status | (32'(set_bits) & m.status_bits());
    idle(1);
    rd(AStatus);
    check_outputs("status set");
    wr(AStatus, 32'h0);
    rd(AStatus);
    wr(AStatus, 32'h0000_0155);
    rd(AStatus);
    wr(AStatus, '1);
    rd(AStatus);

    // Set and clear of one bit in one cycle: the bit stays set
    status_at(1, status_t'(1 << 3));
    m.status[3] = 1'b1;
    idle(1);
    fork
      wr(AStatus, 32'h8);
      status_at(2, status_t'(1 << 3));
    join
    m.status[3] = 1'b1;
    rd(AStatus);
    check_outputs("status set against clear");
    wr(AStatus, 32'h8);
    rd(AStatus);

    // Sensor flags of every core
    for (int c = 0; c < int'(NUM_CORES); c++) begin
      @(negedge clk);
      flags_set_in[c] = 2'(c + 1);
      @(negedge clk);
      flags_set_in[c] = 2'b00;
      m.flags[c] = m.flags[c] | 2'(c + 1);
    end
    for (int c = 0; c < int'(NUM_CORES); c++) rd(core_addr(c, OSensorFlags));
    for (int c = 0; c < int'(NUM_CORES); c++) begin
      wr(core_addr(c, OSensorFlags), 32'h1);
      rd(core_addr(c, OSensorFlags));
    end
    fork
      wr(core_addr(0, OSensorFlags), 32'h3);
      begin
        repeat (2) @(negedge clk);
        flags_set_in[0] = 2'b10;
        @(negedge clk);
        flags_set_in[0] = 2'b00;
      end
    join
    m.flags[0] = 2'b10;
    rd(core_addr(0, OSensorFlags));
    for (int c = 0; c < int'(NUM_CORES); c++) wr(core_addr(c, OSensorFlags), 32'h3);
    for (int c = 0; c < int'(NUM_CORES); c++) rd(core_addr(c, OSensorFlags));
  endtask

  task automatic test_irq();
    wr(AIrqEn, 32'h0000_0020);
    idle(1);
    chk(!irq, "irq low with no status");
    @(negedge clk);
    status_set  = status_t'(1 << 5);
    m.status[5] = 1'b1;
    @(negedge clk);
    status_set = '0;
    #1;
    chk(status[5] && !irq, "status bit visible one cycle before irq");
    @(negedge clk);
    #1;
    chk(irq, "irq one cycle after the status bit");
    // A disabled bit does not raise the interrupt
    wr(AStatus, 32'h20);
    #1;
    chk(!status[5] && irq, "irq still high in the cycle after the clear");
    @(posedge clk);
    #1;
    chk(!irq, "irq low after the clear");
    status_at(1, status_t'(1 << 6));
    m.status[6] = 1'b1;
    idle(3);
    chk(!irq, "irq stays low for a disabled bit");
    wr(AIrqEn, 32'h40);
    idle(2);
    chk(irq, "irq rises when the bit is enabled");
    wr(AIrqEn, 32'h0);
    idle(2);
    chk(!irq, "irq falls when the bit is disabled");
    wr(AStatus, '1);

    // CORE_FAULT raises the interrupt only with per-core rails
    wr(AIrqEn, 32'h800);
    rd(AIrqEn);
    status_at(1, status_t'(1 << 11));
    m.status_set(32'h800);
    idle(2);
    chk(irq == CORE_RAIL_EN, "irq from STATUS.CORE_FAULT");
    rd(AStatus);
    wr(AStatus, 32'h800);
    idle(2);
    chk(!irq, "irq falls after the CORE_FAULT clear");
    wr(AIrqEn, 32'h0);
    check_outputs("irq");
  endtask

  task automatic test_counter_clear();
    int unsigned a;
    clear_droop_cycles.delete();
    clear_res_cycles.delete();
    wr(AClear, 32'h1);
    a = access_cycle;
    idle(2);
    chk(
        clear_droop_cycles.size() == 1 && clear_droop_cycles[0] == a + 1 &&
        clear_res_cycles.size() == 0,
        "DROOP_COUNTS pulse in the cycle after the access");
    clear_droop_cycles.delete();
    wr(AClear, 32'h2);
    a = access_cycle;
    idle(2);
    chk(
        clear_droop_cycles.size() == 0 && clear_res_cycles.size() == (RESIDENCY_EN ? 1 : 0) &&
        (!RESIDENCY_EN || clear_res_cycles[0] == a + 1),
        "RESIDENCY pulse in the cycle after the access");
    clear_res_cycles.delete();
    wr(AClear, 32'hFFFF_FFFF);
    a = access_cycle;
    wr(AClear, 32'h3);
    idle(2);
    chk(
        clear_droop_cycles.size() == 2 && clear_droop_cycles[0] == a + 1 &&
        clear_droop_cycles[1] == a + 3,
        "back-to-back clears give two pulses");
    chk(clear_res_cycles.size() == (RESIDENCY_EN ? 2 : 0), "residency pulses back to back");
    clear_droop_cycles.delete();
    clear_res_cycles.delete();
    rd(AClear);
  endtask

  task automatic write_group(int unsigned base, int unsigned count);
    for (int i = 0; i < int'(count); i++) wr(base + 4 * i, $urandom());
  endtask

  // Non-decreasing random table with headroom at RATIO_MIN
  // HEADROOM of 8 to 16 keeps VMAX - HEADROOM at or below 232, and the codes
  // of every RATIO_MIN fit under VMAX. Without per-core rails the field is
  // random and must be ignored.
  task automatic write_good_vf();
    logic [7:0] code[64];
    logic [7:0] headroom;
    code[0] = 8'($urandom_range(60, 86));
    for (int r = 1; r < 64; r++) code[r] = code[r-1] + 8'($urandom_range(0, 2));
    for (int i = 0; i < 16; i++)
      wr(AVfShadow + 4 * i, {code[4*i+3], code[4*i+2], code[4*i+1], code[4*i]});
    headroom = CORE_RAIL_EN ? 8'($urandom_range(8, 16)) : 8'($urandom());
    wr(AVfCfgShadow, {
       headroom, 2'($urandom()), 6'($urandom_range(0, 63)), 8'd240, 8'($urandom_range(0, 8))});
  endtask

  task automatic test_commit_timing();
    logic [31:0] data;
    bit err;

    // Group written across a boundary without a commit is not adopted
    write_group(AWeightShadow, 24);
    write_group(ALimShadow, 12);
    write_good_vf();
    pulse_boundary();
    pulse_boundary();
    read_all();
    check_outputs("no commit");

    // Weights and limits: pending until the boundary, blocked shadow writes
    wr(ACommit, 32'h6);
    rd(ACommit);
    wr(AWeightShadow, $urandom());
    wr(ALimShadow + 4 * 11, $urandom());
    wr(ALimShadow + 4 * 3, $urandom());
    wr(ACommit, 32'h6);
    wr(ACommit, 32'h0);
    rd(ACommit);
    check_outputs("pending");
    // Read of COMMIT with its first access cycle in the boundary cycle shows
    // pending, the outputs change right after the boundary
    fork
      raw_read(ACommit, data, err);
      begin
        boundary_at(2);
      end
      begin
        bit old_ok;
        bit new_ok;
        repeat (2) @(negedge clk);
        #1;
        old_ok = limits.short_limit == m.mval[ALimActive/4][19:0];
        for (int e = 0; e < 24; e++) old_ok &= weights[e] == m.mval[AWeightActive/4+e][11:0];
        chk(old_ok, "groups unchanged in the boundary cycle");
        @(negedge clk);
        #1;
        new_ok = limits.short_limit == m.mval[ALimShadow/4][19:0];
        for (int e = 0; e < 24; e++) new_ok &= weights[e] == m.mval[AWeightShadow/4+e][11:0];
        chk(new_ok, "groups adopted in the cycle after the boundary");
      end
    join
    chk(!err && data == 32'h6, $sformatf("COMMIT in the boundary cycle reads %h", data));
    m.boundary();
    rd(ACommit);
    read_all();
    check_outputs("adopted");

    // Commit write in the cycle of a boundary waits for the next boundary
    write_group(AWeightShadow, 24);
    write_group(ALimShadow, 12);
    fork
      wr(ACommit, 32'h6);
      boundary_at(2);
    join
    rd(ACommit);
    check_outputs("commit in boundary cycle");
    idle(3);
    check_outputs("commit in boundary cycle, later");
    pulse_boundary();
    rd(ACommit);
    check_outputs("adopted at the next boundary");

    // Commit in the cycle before a boundary is adopted at it
    write_group(AWeightShadow, 3);
    fork
      wr(ACommit, 32'h2);
      boundary_at(3);
    join
    m.boundary();
    rd(ACommit);
    check_outputs("commit before boundary");

    // V/F group: boundaries do not adopt, the sequencer's pulse does
    write_good_vf();
    wr(ACommit, 32'h1);
    rd(ACommit);
    chk(vf_pending, "vf_pending_o follows COMMIT.VF");
    wr(AVfShadow + 4 * 3, $urandom());
    wr(AVfCfgShadow, $urandom());
    pulse_boundary();
    check_outputs("V/F pending across a boundary");
    fork
      adopt_at(1);
      begin
        @(negedge clk);
        #1;
        chk(vf_pending, "pending in the adopt cycle");
        @(negedge clk);
        #1;
        chk(!vf_pending && vf_active.codes == vf_shadow.codes,
            "adopted in the cycle after the pulse");
      end
    join
    m.adopt();
    rd(ACommit);
    read_all();
    check_outputs("V/F adopted");

    // All three at once, adopted independently
    write_good_vf();
    write_group(AWeightShadow, 24);
    write_group(ALimShadow, 12);
    wr(ACommit, 32'hFFFF_FFFF);
    rd(ACommit);
    pulse_boundary();
    rd(ACommit);
    pulse_adopt();
    rd(ACommit);
    read_all();
    check_outputs("all groups");
  endtask

  task automatic set_vf_code(int unsigned r, logic [7:0] code);
    logic [31:0] word;
    word = m.mval[(AVfShadow+4*(r/4))/4];
    word[8*(r%4)+:8] = code;
    wr(AVfShadow + 4 * (r / 4), word);
  endtask

  // Commit straight after the last shadow write, so the check sees it
  task automatic try_vf_commit(bit expect_ok, string what);
    wr(ACommit, 32'h1);
    rd(ACommit);
    rd(AStatus);
    chk(vf_pending == expect_ok && status[0] == !expect_ok, what);
    check_outputs(what);
    wr(AStatus, 32'h1);
    if (expect_ok) pulse_adopt();
  endtask

  task automatic test_vf_check();
    write_good_vf();
    try_vf_commit(1, "good table");

    // Decreasing pair at the bottom, in the middle and at the top
    set_vf_code(1, m.mval[AVfShadow/4][7:0] - 8'd1);
    try_vf_commit(0, "decrease at ratio 1");
    set_vf_code(1, m.mval[AVfShadow/4][7:0]);
    try_vf_commit(1, "equal codes accepted");
    write_good_vf();
    set_vf_code(31, m.vf_code(AVfShadow, 32) + 8'd1);
    try_vf_commit(0, "decrease at ratio 32");
    write_good_vf();
    set_vf_code(63, m.vf_code(AVfShadow, 62) - 8'd1);
    try_vf_commit(0, "decrease at ratio 63");

    // CODE[RATIO_MIN] + GUARD against VMAX, including a sum past eight bits
    for (int r = 0; r < 64; r++) begin
      if (r % 4 == 0) begin
        wr(AVfShadow + 4 * (r / 4), {
           8'(3 * (r + 3) + 40), 8'(3 * (r + 2) + 40), 8'(3 * (r + 1) + 40), 8'(3 * r + 40)});
      end
    end
    // CODE[20] = 100
    wr(AVfCfgShadow, {10'b0, 6'd20, 8'd110, 8'd10});
    try_vf_commit(1, "CODE + GUARD equal to VMAX");
    wr(AVfCfgShadow, {10'b0, 6'd20, 8'd109, 8'd10});
    try_vf_commit(0, "CODE + GUARD above VMAX");
    wr(AVfCfgShadow, {10'b0, 6'd21, 8'd110, 8'd10});
    try_vf_commit(0, "RATIO_MIN moved up");
    // With per-core rails VMAX 240 needs HEADROOM 8, so GUARD makes up the rest
    wr(AVfCfgShadow, {Headroom, 2'b0, 6'd63, 8'd240, 8'(11 - Headroom)});
    try_vf_commit(1, "CODE[63] 229 + GUARD + HEADROOM = VMAX 240");
    wr(AVfCfgShadow, {10'b0, 6'd20, 8'd241, 8'd10});
    try_vf_commit(0, "VMAX above the reset VMAX");
    wr(AVfCfgShadow, {10'b0, 6'd63, 8'd240, 8'd27});
    try_vf_commit(0, "CODE[63] 229 + 27 wraps past eight bits");
    // The active group needs 40 + 11 at ratio 0
    wr(AVfCfgShadow, {10'b0, 6'd0, 8'd40, 8'd0});
    try_vf_commit(0, "RATIO_MIN 0 fits, active ratio 0 does not");
    wr(AVfCfgShadow, {10'b0, 6'd0, 8'd51, 8'd0});
    try_vf_commit(1, "RATIO_MIN 0, no guard");
  endtask

  // Ratio 0 of the active and the shadow group against the lower VMAX. The
  // reset group adds its HEADROOM of 8 with per-core rails.
  task automatic test_vf_pair();
    apply_reset();

    // Active is the reset group, which needs 100 + 4 + HEADROOM at ratio 0
    for (int i = 0; i < 16; i++) begin
      wr(AVfShadow + 4 * i, {8'(4 * i + 43), 8'(4 * i + 42), 8'(4 * i + 41), 8'(4 * i + 40)});
    end
    wr(AVfCfgShadow, {10'b0, 6'd0, 8'(103 + Headroom), 8'd0});
    try_vf_commit(0, "active ratio 0 need above the new VMAX");
    wr(AVfCfgShadow, {10'b0, 6'd5, 8'(103 + Headroom), 8'd0});
    try_vf_commit(0, "RATIO_MIN does not lift the pair check");
    wr(AVfCfgShadow, {10'b0, 6'd0, 8'(104 + Headroom), 8'd0});
    try_vf_commit(1, "active ratio 0 need at the new VMAX");

    // Active now needs 40 at ratio 0 and caps the rail at 104 + HEADROOM
    for (int i = 0; i < 16; i++) begin
      wr(AVfShadow + 4 * i, {8'(4 * i + 103), 8'(4 * i + 102), 8'(4 * i + 101), 8'(4 * i + 100)});
    end
    wr(AVfCfgShadow, {10'b0, 6'd0, 8'd200, 8'(5 + Headroom)});
    try_vf_commit(0, "new ratio 0 need above the active VMAX");
    wr(AVfCfgShadow, {10'b0, 6'd0, 8'd200, 8'(4 + Headroom)});
    try_vf_commit(1, "new ratio 0 need at the active VMAX");

    // Once adopted, the same table passes against itself
    wr(ACommit, 32'h1);
    rd(ACommit);
    chk(vf_pending && !status[0], "table committed again against itself");
    check_outputs("pair check, same table");
    pulse_adopt();
    read_all();
    check_outputs("pair check");
  endtask

  // HEADROOM in the table check, the pair check and the adoption. Without
  // per-core rails the field is ignored and the checks are those of the
  // shared rail.
  task automatic test_headroom_check();
    apply_reset();

    // A core code of 238 at ratio 63 would be cut to 232 by the second step
    // of the resynchronization
    set_vf_code(63, 8'd234);
    wr(AVfCfgShadow, {8'd2, 2'b0, 6'd8, 8'd240, 8'd4});
    try_vf_commit(!CORE_RAIL_EN, "HEADROOM 2 at VMAX 240 with CODE[63] 234");
    wr(AVfCfgShadow, {8'd7, 2'b0, 6'd8, 8'd240, 8'd4});
    try_vf_commit(!CORE_RAIL_EN, "VMAX 240 less HEADROOM 7 is 233");
    wr(AVfCfgShadow, {8'd8, 2'b0, 6'd8, 8'd240, 8'd4});
    try_vf_commit(1, "VMAX 240 less HEADROOM 8 is 232");
    rd(AVfCfgActive);

    // CODE[RATIO_MIN] + GUARD + HEADROOM against VMAX, CODE[8] = 116
    wr(AVfCfgShadow, {8'd80, 2'b0, 6'd8, 8'd200, 8'd4});
    try_vf_commit(1, "116 + 4 + 80 = VMAX 200");
    wr(AVfCfgShadow, {8'd81, 2'b0, 6'd8, 8'd200, 8'd4});
    try_vf_commit(!CORE_RAIL_EN, "116 + 4 + 81 above VMAX 200");
    wr(AVfCfgShadow, {8'd81, 2'b0, 6'd0, 8'd200, 8'd4});
    try_vf_commit(1, "RATIO_MIN 0: 100 + 4 + 81 below VMAX 200");
    wr(AVfCfgShadow, {8'd250, 2'b0, 6'd8, 8'd240, 8'd4});
    try_vf_commit(!CORE_RAIL_EN, "HEADROOM 250 above VMAX, sums past eight bits");
    wr(AVfCfgShadow, {8'd241, 2'b0, 6'd0, 8'd240, 8'd0});
    try_vf_commit(!CORE_RAIL_EN, "HEADROOM 241 above VMAX 240");

    // Ratio 0 with HEADROOM: the active group needs 100 + 4 + 81 with
    // per-core rails
    for (int i = 0; i < 16; i++) begin
      wr(AVfShadow + 4 * i, {8'(4 * i + 43), 8'(4 * i + 42), 8'(4 * i + 41), 8'(4 * i + 40)});
    end
    wr(AVfCfgShadow, {8'd8, 2'b0, 6'd0, 8'd184, 8'd0});
    try_vf_commit(!CORE_RAIL_EN, "active ratio 0 need 185 above the new VMAX 184");
    wr(AVfCfgShadow, {8'd8, 2'b0, 6'd0, 8'd185, 8'd0});
    try_vf_commit(1, "active ratio 0 need 185 at the new VMAX 185");

    // The shadow's own HEADROOM against the active VMAX of 185
    for (int i = 0; i < 16; i++) begin
      wr(AVfShadow + 4 * i, {8'(4 * i + 103), 8'(4 * i + 102), 8'(4 * i + 101), 8'(4 * i + 100)});
    end
    wr(AVfCfgShadow, {8'd86, 2'b0, 6'd0, 8'd220, 8'd0});
    try_vf_commit(!CORE_RAIL_EN, "new ratio 0 need 186 above the active VMAX 185");
    wr(AVfCfgShadow, {8'd85, 2'b0, 6'd0, 8'd220, 8'd0});
    try_vf_commit(1, "new ratio 0 need 185 at the active VMAX 185");
    read_all();
    check_outputs("HEADROOM checks");
    apply_reset();
  endtask

  // Hardware sets and W1C clears of VREG_FAULT
  task automatic test_vreg_fault();
    logic [NUM_CORES-1:0] one;
    logic [NUM_CORES-1:0] two;
    one = NUM_CORES'(1);
    two = NUM_CORES'(2);

    // One core at a time, then partial clears; reserved bits are ignored
    for (int c = 0; c < int'(NUM_CORES); c++) begin
      vreg_fault_at(1, NUM_CORES'(1) << c);
      m.vreg_fault_set(32'(1) << c);
      idle(1);
      rd(AVregFault);
    end
    check_outputs("every core regulator fault set");
    wr(AVregFault, 32'hFFFF_0000);
    rd(AVregFault);
    wr(AVregFault, 32'h0000_5555);
    rd(AVregFault);
    wr(AVregFault, 32'h0);
    rd(AVregFault);
    wr(AVregFault, '1);
    rd(AVregFault);
    check_outputs("core regulator faults cleared");

    // Set and clear of one bit in one cycle: the bit stays set
    vreg_fault_at(1, one);
    m.vreg_fault_set(32'h1);
    idle(1);
    fork
      wr(AVregFault, 32'h1);
      vreg_fault_at(2, one);
    join
    m.vreg_fault_set(32'h1);
    rd(AVregFault);
    check_outputs("core regulator fault set against clear");

    // Clear of one bit as another core's bit is set
    fork
      wr(AVregFault, 32'h1);
      vreg_fault_at(2, two);
    join
    m.vreg_fault_set(32'h2);
    rd(AVregFault);
    check_outputs("clear of core 0 as core 1 is set");

    // Clear, then set again a cycle later: clear for exactly one cycle
    vreg_fault_at(1, one);
    m.vreg_fault_set(32'h1);
    idle(1);
    fork
      wr(AVregFault, 32'h1);
      vreg_fault_at(3, one);
      begin
        repeat (2) @(negedge clk);
        #1;
        chk(vreg_fault[0] == CORE_RAIL_EN, "VREG_FAULT bit set in the access cycle");
        @(negedge clk);
        #1;
        chk(!vreg_fault[0], "VREG_FAULT bit clear in the cycle after the access");
        @(negedge clk);
        #1;
        chk(vreg_fault[0] == CORE_RAIL_EN, "VREG_FAULT bit set again a cycle later");
      end
    join
    m.vreg_fault_set(32'h1);
    rd(AVregFault);
    wr(AVregFault, '1);
    rd(AVregFault);
    check_outputs("core regulator faults");
  endtask

  // Adoptions, locks and commits that land between a setup and its access
  task automatic test_apb_hazards();
    logic [31:0] data;
    apply_reset();

    // Shadow write with its setup in the boundary cycle that adopts the group:
    // the access cycle sees the group adopted, so the write is accepted and
    // lands in the shadow only
    for (int group = 0; group < 2; group++) begin
      int unsigned base;
      base = (group == 0) ? AWeightShadow : ALimShadow;
      write_group(base, 4);
      wr(ACommit, (group == 0) ? 32'h2 : 32'h4);
      m.boundary();
      data = $urandom();
      fork
        wr(base + 4, data);
        boundary_at(1);
      join
      chk(boundary_cycle + 1 == access_cycle, "boundary in the setup cycle");
      rd(base + 4);
      rd(ACommit);
      check_outputs("shadow write set up in the boundary cycle");

      // Access in the boundary cycle: still pending, so refused
      wr(ACommit, (group == 0) ? 32'h2 : 32'h4);
      fork
        wr(base + 4, ~data);
        boundary_at(2);
      join
      m.boundary();
      chk(boundary_cycle == access_cycle, "boundary in the access cycle");
      rd(base + 4);
      rd(ACommit);
      check_outputs("shadow write in the boundary cycle");
    end

    // The same for the V/F group and the adoption pulse
    write_good_vf();
    wr(ACommit, 32'h1);
    m.adopt();
    data = $urandom();
    fork
      wr(AVfShadow + 4 * 2, data);
      adopt_at(1);
    join
    chk(adopt_cycle + 1 == access_cycle, "adoption in the setup cycle");
    rd(AVfShadow + 4 * 2);
    check_outputs("V/F shadow write set up in the adoption cycle");

    write_good_vf();
    wr(ACommit, 32'h1);
    fork
      wr(AVfShadow + 4 * 2, data);
      adopt_at(2);
    join
    m.adopt();
    chk(adopt_cycle == access_cycle, "adoption in the access cycle");
    rd(AVfShadow + 4 * 2);
    check_outputs("V/F shadow write in the adoption cycle");

    // Commit set up in the adoption cycle is a new commit, checked against
    // the newly active table; in the adoption cycle it has no effect
    write_good_vf();
    wr(ACommit, 32'h1);
    m.adopt();
    fork
      wr(ACommit, 32'h1);
      adopt_at(1);
    join
    rd(ACommit);
    chk(vf_pending, "commit set up in the adoption cycle is pending");
    fork
      wr(ACommit, 32'h1);
      adopt_at(2);
    join
    m.adopt();
    rd(ACommit);
    chk(!vf_pending, "commit in the adoption cycle has no effect");
    check_outputs("commit around an adoption");

    // Commit write followed at once by a shadow write of the same group
    wr(ACommit, 32'h2);
    wr(AWeightShadow + 4 * 7, $urandom());
    wr(ACommit, 32'h4);
    wr(ALimShadow + 4 * 9, $urandom());
    write_good_vf();
    wr(ACommit, 32'h1);
    wr(AVfCfgShadow, $urandom());
    wr(AVfShadow, $urandom());
    check_outputs("shadow writes after commits");
    pulse_boundary();
    pulse_adopt();

    // A refused commit leaves the shadow writable
    set_vf_code(10, m.vf_code(AVfShadow, 11) + 8'd1);
    wr(ACommit, 32'h1);
    wr(AVfShadow + 4 * 2, m.mval[(AVfShadow+4*2)/4] ^ 32'h0000_0100);
    rd(AStatus);
    chk(!vf_pending && status[0], "refused commit");
    wr(AStatus, 32'h1);

    // Status set in the first access cycle of its read is not yet seen
    fork
      rd(AStatus);
      status_at(2, status_t'(1 << 4));
    join
    m.status_set(32'h10);
    rd(AStatus);
    wr(AStatus, '1);

    // Lock write followed at once by writes to RW registers and COMMIT
    wr(ACtrl, 32'h1);
    wr(APeriod, $urandom());
    wr(ACommit, 32'h7);
    wr(core_addr(0, OCoreReq), $urandom());
    wr(AWeightShadow, $urandom());
    wr(AStatus, '1);
    read_all();
    check_outputs("writes after the lock");
    apply_reset();
  endtask

  // A flop behind mvp_clock_gate must sample the values of the same edge as
  // a flop on clk, including values that a flop on clk changes at that edge
  task automatic test_gate_sampling();
    gate_run = 1;
    idle(400);
    gate_run = 0;
    idle(2);
    chk(gate_checks > 300 && gate_loads > 100 && gate_loads < gate_checks,
        $sformatf("gated flop checked %0d times, loaded %0d times", gate_checks, gate_loads));
    chk(gate_errors == 0, $sformatf("gated flop sampled late %0d times", gate_errors));
  endtask

  task automatic test_lock();
    // CTRL sets lock and mode; afterwards only W1C and COUNTER_CLEAR pass
    write_good_vf();
    wr(ACtrl, 32'h3);
    rd(ACtrl);
    check_outputs("locked");
    wr(ACtrl, 32'h0);
    wr(ACommit, 32'h7);
    for (int unsigned addr = 0; addr < 4096; addr += 4) begin
      if (m.kind[addr/4] == KRw) wr(addr, $urandom());
    end
    status_at(1, status_t'(1 << 2));
    m.status[2] = 1'b1;
    wr(AStatus, 32'h4);
    wr(core_addr(NUM_CORES - 1, OSensorFlags), 32'h3);
    vreg_fault_at(1, '1);
    m.vreg_fault_set('1);
    wr(AVregFault, 32'h1);
    rd(AVregFault);
    clear_droop_cycles.delete();
    wr(AClear, 32'h1);
    idle(2);
    chk(clear_droop_cycles.size() == 1, "COUNTER_CLEAR accepted under lock");
    clear_droop_cycles.delete();
    clear_res_cycles.delete();
    read_all();
    check_outputs("lock");
    apply_reset();
    rd(ACtrl);
    wr(ACtrl, 32'h0);
    rd(ACtrl);
    wr(APeriod, 32'h3);
    rd(APeriod);
  endtask

  task automatic test_reset_mid_access();
    // Write aborted by reset in its access cycle
    wr(APeriod, 32'h55);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b1;
    apb_paddr = addr_t'(APeriod);
    apb_pwdata = 32'hAA;
    apb_pstrb = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    chk(apb_pready, "write ready before reset");
    #2;
    rst_n = 1'b0;
    #1;
    chk(!apb_pready && !apb_pslverr, "ready drops with reset");
    repeat (2) begin
      @(negedge clk);
      #1;
      chk(!apb_pready, "ready low while in reset");
    end
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    m.reset();
    @(negedge clk);
    rst_n = 1'b1;
    // Setup in the first cycle after reset
    rd(APeriod, 1);
    check_outputs("reset in a write");

    // Read aborted by reset in its wait state
    wr(ADvfsTimeout, 32'h1234_5678);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = addr_t'(ADvfsTimeout);
    @(negedge clk);
    apb_penable = 1'b1;
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    #1;
    chk(!apb_pready, "ready low in reset during a read");
    @(negedge clk);
    #1;
    chk(!apb_pready, "read does not complete in reset");
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    m.reset();
    @(negedge clk);
    rst_n = 1'b1;
    wr(ADvfsTimeout, 32'h0BAD_F00D, 4'hF, 1);
    rd(ADvfsTimeout);
    read_all();
    check_outputs("reset in a read");

    // Read held through reset: its first cycle out of reset stands in for
    // the setup, so it completes in its third cycle with the value after reset
    for (int unsigned index = 0; index < 2; index++) begin
      int unsigned addr;
      int unsigned waits;
      logic [31:0] exp_data;
      bit exp_err;
      addr = (index == 0) ? ADvfsTimeout : 'h0B0;
      wr(ADvfsTimeout, 32'h0F0F_0F0F);
      held_read = 1;
      @(negedge clk);
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = 1'b0;
      apb_paddr = addr_t'(addr);
      @(negedge clk);
      apb_penable = 1'b1;
      #2;
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      m.reset();
      m.read(addr, ro_source(addr), exp_data, exp_err);
      rst_n = 1'b1;
      waits = 0;
      #1;
      while (!apb_pready && waits < 8) begin
        @(negedge clk);
        #1;
        waits++;
      end
      chk(waits == 2 && apb_prdata == exp_data && apb_pslverr == exp_err, $sformatf(
          "held read %h: %0d waits, %h error %b, expected 2 waits, %h error %b", addr, waits,
          apb_prdata, apb_pslverr, exp_data, exp_err));
      @(posedge clk);
      #1;
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      held_read = 0;
    end
    rd(ADvfsTimeout);
    check_outputs("read held through reset");
  endtask

  task automatic test_first_cycle_after_reset();
    wr(ACtrl, 32'h1);
    apply_reset();
    wr(ALimShadow, 32'h000C_0DE0, 4'hF, 1);
    rd(ALimShadow);
    apply_reset();
    wr(core_addr(NUM_CORES - 1, ODroopCfg), $urandom(), 4'hF, 1);
    rd(core_addr(NUM_CORES - 1, ODroopCfg));
    apply_reset();
    rd(ACtrl, 1);
    wr(ACommit, 32'h4);
    pulse_boundary();
    read_all();
    check_outputs("first cycle after reset");
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================
  initial begin
    cyc = 0;
    errors = 0;
    checks = 0;
    droop_strobes = 0;
    droop_refusals = 0;
    dvfs_strobes = 0;
    dvfs_refusals = 0;
    leak_strobes = 0;
    leak_refusals = 0;
    m = new();
    held_read = 0;
    // Reset falls after time zero, so the asynchronous reset sees an edge
    // also on flops behind a closed clock gate
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    boundary = 1'b0;
    vf_adopt = 1'b0;
    status_set = '0;
    vreg_fault_set = '0;
    foreach (flags_set_in[c]) flags_set_in[c] = 2'b00;
    randomize_inputs();
    m.reset();
    $display("tb_regfile: NUM_CORES=%0d CURRENT_LIMIT_EN=%0d RESIDENCY_EN=%0d CORE_RAIL_EN=%0d",
             NUM_CORES, CURRENT_LIMIT_EN, RESIDENCY_EN, CORE_RAIL_EN);
    repeat (3) @(negedge clk);
    #1;
    chk(!apb_pready && !irq, "outputs low in reset");
    rst_n = 1'b1;

    test_reset_values();
    test_rw_readback();
    test_write_errors();
    test_removed();
    test_ro_inputs();
    test_energy();
    test_w1c();
    test_irq();
    test_counter_clear();
    test_commit_timing();
    test_vf_check();
    test_vf_pair();
    test_headroom_check();
    test_vreg_fault();
    test_apb_hazards();
    test_gate_sampling();
    test_reset_mid_access();
    test_first_cycle_after_reset();
    test_lock();

    idle(4);
    chk(droop_strobes > 0 && droop_refusals > 0, $sformatf(
        "droop strobe seen for %0d accepted and %0d refused writes", droop_strobes,
        droop_refusals));
    chk(dvfs_strobes > 0 && dvfs_refusals > 0, $sformatf(
        "sequencer strobe seen for %0d accepted and %0d refused writes", dvfs_strobes,
        dvfs_refusals));
    chk(leak_strobes > 0 && leak_refusals > 0, $sformatf(
        "leakage strobe seen for %0d accepted and %0d refused writes", leak_strobes,
        leak_refusals));
    errors += m.errors;
    checks += m.checks;
    $display("tb_regfile: %0d checks, %0d errors, %0d cycles", checks, errors, cyc);
    if (errors != 0 || checks < 1000) begin
      $fatal(1, "tb_regfile: FAILED");
    end
    $display("tb_regfile: PASSED");
    $finish;
  end

  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "tb_regfile: watchdog");
  end

endmodule
