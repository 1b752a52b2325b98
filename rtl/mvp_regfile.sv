// ============================================================================
// mvp_regfile.sv : APB4 register file, shadow groups and interrupt
// ============================================================================

module mvp_regfile
  import mvp_pkg::*;
  import mvp_regfile_pkg::*;
#(
    parameter int unsigned NUM_CORES        = 16,
    parameter bit          CURRENT_LIMIT_EN = 1'b1,
    parameter bit          RESIDENCY_EN     = 1'b1,
    parameter bit          CORE_RAIL_EN     = 1'b1
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // APB4 slave
    input  logic         apb_psel_i,
    input  logic         apb_penable_i,
    input  logic         apb_pwrite_i,
    input  addr_t        apb_paddr_i,
    input  logic  [31:0] apb_pwdata_i,
    input  logic  [ 3:0] apb_pstrb_i,
    output logic  [31:0] apb_prdata_o,
    output logic         apb_pready_o,
    output logic         apb_pslverr_o,

    // Timebase
    input logic        boundary_i,
    input logic [ 7:0] period_index_i,
    input logic [15:0] interval_count_i,

    // Configuration
    output pcu_cfg_t                     cfg_o,
    output core_cfg_t    [NUM_CORES-1:0] core_cfg_o,
    output logic         [NUM_CORES-1:0] droop_written_o,
    output logic                         dvfs_written_o,
    output vf_group_t                    vf_shadow_o,
    output vf_group_t                    vf_active_o,
    output logic                         vf_pending_o,
    input  logic                         vf_adopt_i,
    output weights_t                     weights_o,
    output limit_group_t                 limits_o,

    // Status
    input  status_t                          status_set_i,
    output status_t                          status_o,
    input  sensor_flags_t    [NUM_CORES-1:0] sensor_flags_set_i,
    input  sensor_status_t   [NUM_CORES-1:0] sensor_status_i,
    input  core_dvfs_t       [NUM_CORES-1:0] core_dvfs_i,
    input  rail_dvfs_t                       rail_dvfs_i,
    input  throttle_status_t [NUM_CORES-1:0] throttle_status_i,
    input  arb_counters_t    [NUM_CORES-1:0] counters_i,
    input  core_thermal_t    [NUM_CORES-1:0] core_thermal_i,
    input  snap_status_t     [NUM_CORES-1:0] snap_status_i,
    input  core_result_t     [NUM_CORES-1:0] core_result_i,
    input  ratio_t           [NUM_CORES-1:0] alloc_ratio_i,
    input  pkg_result_t                      pkg_result_i,
    input  core_vreg_t       [NUM_CORES-1:0] core_vreg_i,
    input  logic             [NUM_CORES-1:0] vreg_fault_set_i,
    output logic             [NUM_CORES-1:0] vreg_fault_o,
    output logic                             leak_written_o,

    output logic irq_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Types and constants
  // ==========================================================================
  // Sums of up to three codes, which never wrap
  localparam int unsigned NeedW = VcodeW + 2;
  typedef logic [NeedW-1:0] need_t;

  // Table check of the shadow alone: non-decreasing table, the minimum ratio
  // under VMAX, and VMAX within reach of the resynchronization
  function automatic logic vf_table_ok(vf_group_t group);
    logic  ok;
    need_t need;
    need_t core_cap;
    ok = vf_rising(group.codes);
    need = need_t'(group.codes[group.ratio_min]) + need_t'(group.guard) + need_t'(group.headroom);
    core_cap = need_t'(ResyncCoreVcode) + need_t'(group.headroom);
    if (need > need_t'(group.vmax)) begin
      ok = 1'b0;
    end
    // The resynchronization after reset raises the rail to the reset VMAX
    // before any ratio moves, so no group may allow a higher rail
    if (group.vmax > VmaxReset) begin
      ok = 1'b0;
    end
    // With per-core rails its second step sets every core code to the reset
    // VMAX less the reset HEADROOM while the ratios are still unknown, so no
    // group may allow a higher core code. HEADROOM is zero without them.
    if (CORE_RAIL_EN && (group.headroom > group.vmax || need_t'(group.vmax) > core_cap)) begin
      ok = 1'b0;
    end
    return ok;
  endfunction

  localparam logic VfResetOk = vf_table_ok(vf_reset_group(CORE_RAIL_EN));

  // Access types that the lock blocks
  function automatic logic locked_type(access_e access);
    return access == AccRw || access == AccW1s;
  endfunction

  // Access type of a byte address
  function automatic decode_t decode(addr_t addr);
    decode_t     result;
    addr_t       offset;
    word_idx_t   word;
    weight_idx_t weight;
    logic        limit_word_ok;
    logic        weight_word_ok;

    result         = DecodeNone;
    offset         = {5'b0, addr[6:0]};
    word           = addr[5:2];
    weight         = addr[6:2];
    limit_word_ok  = 32'(word) < LimitWords;
    weight_word_ok = 32'(weight) < NumEvents;

    if (addr[1:0] != 2'b00) begin
      result.access = AccNone;
    end else if (addr[11]) begin
      if (32'(addr[10:7]) < NUM_CORES) begin
        unique case (offset)
          CoreDroopCfg, CoreDroopCal, CoreReq: result.access = AccRw;
          CoreSensorFlags: result.access = AccW1c;
          CoreSensorStatus, CoreDvfsStatus, CoreThrottleStatus, CoreDroopCount1, CoreDroopCount2,
          CoreTempStatus, CoreSnapStatus, CoreActSumLo, CoreActSumHi, CoreDynPower,
          CoreLeakPower, CoreAllocStatus:
          result.access = AccRo;
          CoreResDroop, CoreResThermal, CoreResCap: begin
            result.access  = AccRo;
            result.removed = !RESIDENCY_EN;
          end
          CoreResCurrent: begin
            result.access  = AccRo;
            result.removed = !(RESIDENCY_EN && CURRENT_LIMIT_EN);
          end
          CoreVregStatus, CoreCurrent: begin
            result.access  = AccRo;
            result.removed = !CORE_RAIL_EN;
          end
          default: result.access = AccNone;
        endcase
      end
    end else if (addr[11:6] == RegLimitShadow[11:6] && limit_word_ok) begin
      result.access = AccRw;
      result.shadow = 1'b1;
      result.group = GroupLimits;
      result.removed = !CURRENT_LIMIT_EN && (word == LimPeakCurrent[5:2] ||
                                             word == LimCurrentHyst[5:2]);
    end else if (addr[11:6] == RegLimitActive[11:6] && limit_word_ok) begin
      result.access = AccRo;
      result.group = GroupLimits;
      result.removed = !CURRENT_LIMIT_EN && (word == LimPeakCurrent[5:2] ||
                                             word == LimCurrentHyst[5:2]);
    end else if (addr[11:6] == RegVfShadow[11:6] || addr == RegVfCfgShadow) begin
      result.access = AccRw;
      result.shadow = 1'b1;
      result.group  = GroupVf;
    end else if (addr[11:6] == RegVfActive[11:6] || addr == RegVfCfgActive) begin
      result.access = AccRo;
    end else if (addr[11:7] == RegWeightShadow[11:7] && weight_word_ok) begin
      result.access = AccRw;
      result.shadow = 1'b1;
      result.group  = GroupWeights;
    end else if (addr[11:7] == RegWeightActive[11:7] && weight_word_ok) begin
      result.access = AccRo;
    end else begin
      unique case (addr)
        RegCtrl, RegPeriod, RegIrqEn, RegDvfsTimeout, RegThrottleCfg, RegTelemCfg, RegThermalCfg,
        RegLeakL0, RegLeakCoef, RegLeakRef, RegWindowCfg:
        result.access = AccRw;
        RegVregTimeout: begin
          result.access  = AccRw;
          result.removed = !CORE_RAIL_EN;
        end
        RegVregFault: begin
          result.access  = AccW1c;
          result.removed = !CORE_RAIL_EN;
        end
        RegCommit: result.access = AccW1s;
        RegStatus: result.access = AccW1c;
        RegCounterClear: result.access = AccWo;
        RegId, RegTime, RegRailStatus, RegPkgPower, RegShortAvg, RegLongAvg, RegEnergyLo,
        RegEnergyHi, RegBudget, RegGrantedSum, RegMinFeasible, RegCapStatus, RegMaxTemp,
        RegIntervalStatus:
        result.access = AccRo;
        // Kept with per-core rails, which form package power from it
        RegPkgCurrent: begin
          result.access  = AccRo;
          result.removed = !(CURRENT_LIMIT_EN || CORE_RAIL_EN);
        end
        default: result.access = AccNone;
      endcase
    end
    return result;
  endfunction

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic                             setup;
  decode_t                          setup_dec;
  logic                             setup_err;
  group_set_t                       pending_kept;
  logic                             request_clk;
  logic                             access_q;
  logic                             write_q;
  addr_t                            addr_q;
  decode_t                          dec_q;
  logic                             wr_err_q;
  logic                             pready_q;
  logic                             pslverr_q;

  logic                             wr_ok;
  logic                             rd_first;
  logic       [         31:0]       rdata_q;
  logic       [         31:0]       rdata;
  logic                             read_zero;
  logic       [         31:0]       rdata_raw;

  logic       [ CoreIdxW-1:0]       core_sel;
  addr_t                            core_offset;
  logic                             core_mapped;
  logic       [NUM_CORES-1:0]       core_wr;
  logic       [NUM_CORES-1:0][31:0] core_rdata;

  pcu_cfg_t                         cfg_q;

  group_set_t                       pending_q;
  group_set_t                       pending_d;
  group_set_t                       commit_set;
  logic                             commit_we;
  need_t                            need_active;
  need_t                            need_shadow;
  need_t                            pair_need;
  vcode_t                           pair_headroom;
  vcode_t                           pair_vmax;
  logic                             vf_pair_ok;
  logic                             vf_ok;
  logic                             vf_refuse;
  logic                             adopt_weights;
  logic                             adopt_limits;
  logic                             vf_recheck_q;
  logic                             vf_table_ok_q;

  logic       [         31:0]       group_rdata;
  vf_group_t                        vf_shadow;
  vf_group_t                        vf_active;

  // ==========================================================================
  // APB handshake
  // ==========================================================================
  // The request is decoded in the setup cycle and both handshake outputs come
  // straight from registers, so no port input reaches them in the same cycle.
  // A write error is decided at setup from the state that the access cycle
  // will see: the only change that can land in between is an adoption, which
  // clears pending at the end of the setup cycle. An access that was held
  // through reset has no setup cycle after it, so its first cycle out of
  // reset is taken as one and the access completes a cycle later.
  assign setup        = apb_psel_i && (!apb_penable_i || !(access_q || pready_q));
  assign pending_kept = pending_q & ~{adopt_limits, adopt_weights, vf_adopt_i};

  always_comb begin
    setup_dec = decode(apb_paddr_i);
    setup_err = 1'b0;
    if (setup_dec.access == AccNone || apb_pstrb_i != 4'hF) begin
      setup_err = 1'b1;
    end else if (!setup_dec.removed) begin
      // Removed registers accept any full-word write
      if (setup_dec.access == AccRo) begin
        setup_err = 1'b1;
      end else if (cfg_q.lock && locked_type(setup_dec.access)) begin
        setup_err = 1'b1;
      end else if (setup_dec.shadow && pending_kept[setup_dec.group]) begin
        setup_err = 1'b1;
      end
    end
  end

  mvp_clock_gate u_request_gate (
      .clk_i    (clk_i),
      .en_i     (setup),
      .test_en_i(1'b0),
      .clk_o    (request_clk)
  );

  always_ff @(posedge request_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q  <= 1'b0;
      addr_q   <= '0;
      dec_q    <= DecodeNone;
      wr_err_q <= 1'b0;
    end else begin
      write_q  <= apb_pwrite_i;
      addr_q   <= apb_paddr_i;
      dec_q    <= setup_dec;
      wr_err_q <= setup_err;
    end
  end

  // Writes complete in the first access cycle, reads in the second
  assign wr_ok    = access_q && write_q && !wr_err_q;
  assign rd_first = access_q && !write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q  <= 1'b0;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      access_q  <= setup;
      pready_q  <= (setup && apb_pwrite_i) || rd_first;
      pslverr_q <= (setup && apb_pwrite_i && setup_err) || (rd_first && dec_q.access == AccNone);
    end
  end

  mvp_gated_reg #(
      .WIDTH      (32),
      .RESET_VALUE('0)
  ) u_rdata (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (rd_first),
      .d_i   (rdata),
      .q_o   (rdata_q)
  );

  assign apb_pready_o  = pready_q;
  assign apb_pslverr_o = pslverr_q;
  assign apb_prdata_o  = rdata_q;

  // ==========================================================================
  // Registered address
  // ==========================================================================
  assign core_sel      = addr_q[10:7];
  assign core_offset   = {5'b0, addr_q[6:0]};
  assign core_mapped   = addr_q[11] && (32'(core_sel) < NUM_CORES);

  // ==========================================================================
  // Global configuration
  // ==========================================================================
  mvp_regfile_config #(
      .CURRENT_LIMIT_EN(CURRENT_LIMIT_EN),
      .RESIDENCY_EN    (RESIDENCY_EN),
      .CORE_RAIL_EN    (CORE_RAIL_EN)
  ) u_config (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .wr_en_i(wr_ok),
      .addr_i (addr_q),
      .wdata_i(apb_pwdata_i),
      .cfg_o  (cfg_q)
  );

  assign cfg_o = cfg_q;

  // Sequencer strobe, high in the first cycle that shows an accepted write to
  // CTRL or to a CORE_REQ, and in the first cycle after reset
  logic dvfs_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dvfs_written_q <= 1'b1;
    end else begin
      dvfs_written_q <= wr_ok && ((addr_q == RegCtrl) || (core_mapped && (core_offset == CoreReq)));
    end
  end

  assign dvfs_written_o = dvfs_written_q;

  // Leakage strobe, high in the first cycle that shows an accepted write to
  // LEAK_COEF or LEAK_REF
  if (CORE_RAIL_EN) begin : g_leak_written
    logic leak_written_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        leak_written_q <= 1'b0;
      end else begin
        leak_written_q <= wr_ok && ((addr_q == RegLeakCoef) || (addr_q == RegLeakRef));
      end
    end

    assign leak_written_o = leak_written_q;
  end else begin : g_no_leak_written
    assign leak_written_o = 1'b0;
  end

  // ==========================================================================
  // Commit and adoption
  // ==========================================================================
  assign commit_we     = wr_ok && addr_q == RegCommit;
  assign commit_set    = commit_we ? group_set_t'(apb_pwdata_i) & ~pending_q : '0;
  assign vf_ok         = vf_table_ok_q && vf_pair_ok;
  assign vf_refuse     = commit_set[GroupVf] && !vf_ok;

  // A commit in a boundary cycle sets pending only at the end of that cycle,
  // so adoption waits for the next boundary
  assign adopt_weights = boundary_i && pending_q[GroupWeights];
  assign adopt_limits  = boundary_i && pending_q[GroupLimits];

  always_comb begin
    pending_d          = pending_q | commit_set;
    pending_d[GroupVf] = vf_adopt_i ? 1'b0 : pending_q[GroupVf] || (commit_set[GroupVf] && vf_ok);
    if (adopt_weights) begin
      pending_d[GroupWeights] = 1'b0;
    end
    if (adopt_limits) begin
      pending_d[GroupLimits] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (commit_we || vf_adopt_i || adopt_weights || adopt_limits) begin
      pending_q <= pending_d;
    end
  end

  assign vf_pending_o = pending_q[GroupVf];

  // The table check runs one cycle after each V/F shadow write. The next
  // commit write is at least two cycles later, so the registered result is
  // always current when it is used. The pair check below reads the active
  // table as well, which an adoption can change one cycle before a commit, so
  // it stays combinational.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vf_recheck_q <= '0;
    end else begin
      vf_recheck_q <= wr_ok && dec_q.shadow && dec_q.group == GroupVf;
    end
  end

  // Ratio 0 must also fit both groups under the lower VMAX, or an adoption
  // has no safe ratio to hold the cores at. An adoption applies the higher
  // need and the larger HEADROOM of the two groups at once, so the larger
  // HEADROOM is added to the higher need. The tables are non-decreasing, so
  // if ratio 0 does not fit, no ratio does.
  assign need_active = need_t'(vf_active.codes[0]) + need_t'(vf_active.guard);
  assign need_shadow = need_t'(vf_shadow.codes[0]) + need_t'(vf_shadow.guard);
  assign pair_headroom = (vf_active.headroom > vf_shadow.headroom) ? vf_active.headroom :
      vf_shadow.headroom;
  assign pair_need = ((need_active > need_shadow) ? need_active : need_shadow) +
      need_t'(pair_headroom);
  assign pair_vmax = (vf_active.vmax < vf_shadow.vmax) ? vf_active.vmax : vf_shadow.vmax;
  assign vf_pair_ok = pair_need <= need_t'(pair_vmax);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vf_table_ok_q <= VfResetOk;
    end else if (vf_recheck_q) begin
      vf_table_ok_q <= vf_table_ok(vf_shadow);
    end
  end

  // ==========================================================================
  // Shadow groups
  // ==========================================================================
  mvp_regfile_groups #(
      .CURRENT_LIMIT_EN(CURRENT_LIMIT_EN),
      .CORE_RAIL_EN    (CORE_RAIL_EN)
  ) u_groups (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_en_i        (wr_ok),
      .addr_i         (addr_q),
      .wdata_i        (apb_pwdata_i),
      .rdata_o        (group_rdata),
      .vf_adopt_i     (vf_adopt_i),
      .adopt_weights_i(adopt_weights),
      .adopt_limits_i (adopt_limits),
      .pending_i      (pending_q),
      .vf_shadow_o    (vf_shadow),
      .vf_active_o    (vf_active),
      .weights_o      (weights_o),
      .limits_o       (limits_o)
  );

  assign vf_shadow_o = vf_shadow;
  assign vf_active_o = vf_active;

  // ==========================================================================
  // Per-core blocks
  // ==========================================================================
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    assign core_wr[core] = wr_ok && core_mapped && (32'(core_sel) == core);

    mvp_regfile_core #(
        .CURRENT_LIMIT_EN(CURRENT_LIMIT_EN),
        .RESIDENCY_EN    (RESIDENCY_EN),
        .CORE_RAIL_EN    (CORE_RAIL_EN)
    ) u_core (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .wr_en_i           (core_wr[core]),
        .offset_i          (core_offset),
        .wdata_i           (apb_pwdata_i),
        .rdata_o           (core_rdata[core]),
        .cfg_o             (core_cfg_o[core]),
        .droop_written_o   (droop_written_o[core]),
        .sensor_flags_set_i(sensor_flags_set_i[core]),
        .sensor_status_i   (sensor_status_i[core]),
        .core_dvfs_i       (core_dvfs_i[core]),
        .throttle_status_i (throttle_status_i[core]),
        .counters_i        (counters_i[core]),
        .core_thermal_i    (core_thermal_i[core]),
        .snap_status_i     (snap_status_i[core]),
        .core_result_i     (core_result_i[core]),
        .alloc_ratio_i     (alloc_ratio_i[core]),
        .core_vreg_i       (core_vreg_i[core])
    );
  end

  // ==========================================================================
  // Status, interrupt and read mux
  // ==========================================================================
  mvp_regfile_status #(
      .NUM_CORES       (NUM_CORES),
      .CURRENT_LIMIT_EN(CURRENT_LIMIT_EN),
      .RESIDENCY_EN    (RESIDENCY_EN),
      .CORE_RAIL_EN    (CORE_RAIL_EN)
  ) u_status (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wr_en_i         (wr_ok),
      .rd_first_i      (rd_first),
      .addr_i          (addr_q),
      .wdata_i         (apb_pwdata_i),
      .rdata_o         (rdata_raw),
      .period_index_i  (period_index_i),
      .interval_count_i(interval_count_i),
      .cfg_i           (cfg_q),
      .pending_i       (pending_q),
      .group_rdata_i   (group_rdata),
      .core_rdata_i    (core_rdata),
      .rail_dvfs_i     (rail_dvfs_i),
      .pkg_result_i    (pkg_result_i),
      .status_set_i    (status_set_i),
      .vf_refuse_i     (vf_refuse),
      .status_o        (status_o),
      .vreg_fault_set_i(vreg_fault_set_i),
      .vreg_fault_o    (vreg_fault_o),
      .irq_o           (irq_o)
  );

  // Unmapped, write-only and removed registers read zero
  assign read_zero = dec_q.access == AccNone || dec_q.access == AccWo || dec_q.removed;
  assign rdata     = read_zero ? '0 : rdata_raw;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // APB protocol at the inputs
  `MVP_ASSUME(m_enable_needs_select, apb_penable_i |-> apb_psel_i, clk_i, rst_ni)
  `MVP_ASSUME(m_access_after_setup, apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i,
              clk_i, rst_ni)
  `MVP_ASSUME(m_addr_held, access_q |-> $stable(apb_paddr_i) && $stable(apb_pwrite_i), clk_i,
              rst_ni)
  `MVP_ASSUME(m_data_held, access_q |-> $stable(apb_pwdata_i) && $stable(apb_pstrb_i), clk_i,
              rst_ni)

  // Ready timing
  `MVP_ASSERT(a_write_no_wait, access_q && write_q |-> apb_pready_o, clk_i, rst_ni)
  `MVP_ASSERT(a_read_one_wait, rd_first |-> !apb_pready_o ##1 apb_pready_o, clk_i, rst_ni)
  `MVP_ASSERT(a_ready_in_access, apb_pready_o |-> apb_psel_i && apb_penable_i, clk_i, rst_ni)
  `MVP_ASSERT(a_error_with_ready, apb_pslverr_o |-> apb_pready_o, clk_i, rst_ni)
  `MVP_ASSERT(a_no_setup_in_access, access_q |-> !setup, clk_i, rst_ni)

  // Pending clears only at a boundary or on adoption
  `MVP_ASSERT(a_weights_held, $fell(pending_q[GroupWeights]) |-> $past(boundary_i), clk_i, rst_ni)
  `MVP_ASSERT(a_limits_held, $fell(pending_q[GroupLimits]) |-> $past(boundary_i), clk_i, rst_ni)
  `MVP_ASSERT(a_vf_held, $fell(pending_q[GroupVf]) |-> $past(vf_adopt_i), clk_i, rst_ni)
  `MVP_ASSERT(a_adopt_when_pending, vf_adopt_i |-> pending_q[GroupVf], clk_i, rst_ni)

  // The registered write error matches the state of the access cycle
  `MVP_ASSERT(
      a_pending_error,
      access_q && write_q && dec_q.shadow && !dec_q.removed && pending_q[dec_q.group] |-> wr_err_q,
      clk_i, rst_ni)
  `MVP_ASSERT(a_lock_error, access_q && write_q && cfg_q.lock && !dec_q.removed && locked_type(
                            dec_q.access) |-> wr_err_q, clk_i, rst_ni)

  // Accepted writes are at least two cycles apart, so the strobe is one cycle
  `MVP_ASSERT(a_leak_pulse, leak_written_o |=> !leak_written_o, clk_i, rst_ni)

  // The table check result is current at every commit write
  `MVP_ASSERT(a_vf_check_current, commit_we |-> !vf_recheck_q, clk_i, rst_ni)

  // ==========================================================================
  // Cover points
  // ==========================================================================
`ifndef SYNTHESIS
  logic cover_write;
  logic cover_written;
  logic cover_refused;

  assign cover_write   = access_q && write_q;
  assign cover_written = cover_write && !wr_err_q;
  assign cover_refused = cover_write && wr_err_q && !dec_q.removed;

  // Refused writes
  `MVP_COVER(c_lock_refuses,
             cover_refused && cfg_q.lock && ((dec_q.access == AccRw) || (dec_q.access == AccW1s)),
             clk_i, rst_ni)
  `MVP_COVER(c_vf_pending_refuses,
             cover_refused && dec_q.shadow && (dec_q.group == GroupVf) && pending_q[GroupVf],
             clk_i, rst_ni)
  `MVP_COVER(
      c_weights_pending_refuses,
      cover_refused && dec_q.shadow && (dec_q.group == GroupWeights) && pending_q[GroupWeights],
      clk_i, rst_ni)
  `MVP_COVER(
      c_limits_pending_refuses,
      cover_refused && dec_q.shadow && (dec_q.group == GroupLimits) && pending_q[GroupLimits],
      clk_i, rst_ni)

  // Commit and adoption at a boundary
  `MVP_COVER(
      c_commit_at_boundary,
      cover_written && (addr_q == RegCommit) && boundary_i && (apb_pwdata_i[NumGroups-1:0] != '0),
      clk_i, rst_ni)
  `MVP_COVER(c_access_at_adoption, access_q && boundary_i && (pending_q != '0), clk_i, rst_ni)

  // An access held through reset
  `MVP_COVER(c_access_from_reset, apb_psel_i && apb_penable_i && !access_q && !pready_q, clk_i,
             rst_ni)
`endif

endmodule
