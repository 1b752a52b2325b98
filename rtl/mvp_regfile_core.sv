// ============================================================================
// mvp_regfile_core.sv : per-core register block
// ============================================================================

module mvp_regfile_core
  import mvp_pkg::*;
#(
    parameter bit CURRENT_LIMIT_EN = 1'b1,
    parameter bit RESIDENCY_EN     = 1'b1,
    parameter bit CORE_RAIL_EN     = 1'b1
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Accepted write and read select, offset within the block
    input  logic         wr_en_i,
    input  addr_t        offset_i,
    input  logic  [31:0] wdata_i,
    output logic  [31:0] rdata_o,

    output core_cfg_t cfg_o,
    output logic      droop_written_o,

    input sensor_flags_t    sensor_flags_set_i,
    input sensor_status_t   sensor_status_i,
    input core_dvfs_t       core_dvfs_i,
    input throttle_status_t throttle_status_i,
    input arb_counters_t    counters_i,
    input core_thermal_t    core_thermal_i,
    input snap_status_t     snap_status_i,
    input core_result_t     core_result_i,
    input ratio_t           alloc_ratio_i,
    input core_vreg_t       core_vreg_i
);

  `include "mvp_assert.svh"

  localparam bit ResCurrentEn = CURRENT_LIMIT_EN && RESIDENCY_EN;

  // DROOP_CFG holds the enables, throttle and codes, DROOP_CAL the rest
  // verilog_format: off
  localparam int unsigned DroopCfgW = 2 + ThrottleW + 3 * DroopCodeW;
  localparam int unsigned DroopCalW = $bits(droop_cfg_t) - DroopCfgW;
  // verilog_format: on

  localparam alloc_cfg_t AllocReset = '{request: BootRatio, floor: BootRatio, weight: 8'd1};

  logic          droop_cfg_load;
  logic          droop_cal_load;
  logic          droop_written_q;
  droop_cfg_t    droop_d;
  droop_cfg_t    droop_q;
  alloc_cfg_t    alloc_d;
  alloc_cfg_t    alloc_q;
  sensor_flags_t flags_q;

  logic          flags_clear;
  logic          flags_en;
  sensor_flags_t flags_d;

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  assign droop_cfg_load = wr_en_i && offset_i == CoreDroopCfg;
  assign droop_cal_load = wr_en_i && offset_i == CoreDroopCal;

  // Write data in the field layout of both droop registers
  assign droop_d = '{
          l2_en: wdata_i[31],
          l1_en: wdata_i[30],
          throttle: wdata_i[26:24],
          hyst: wdata_i[21:16],
          level2: wdata_i[13:8],
          level1: wdata_i[5:0],
          release_time: wdata_i[23:16],
          window: wdata_i[10:8],
          offset: wdata_i[5:0]
      };

  // The droop configuration resets to zero
  mvp_gated_reg #(
      .WIDTH      (DroopCfgW),
      .RESET_VALUE('0)
  ) u_droop_cfg (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(droop_cfg_load),
      .d_i({
        droop_d.l2_en, droop_d.l1_en, droop_d.throttle, droop_d.hyst, droop_d.level2, droop_d.level1
      }),
      .q_o({
        droop_q.l2_en, droop_q.l1_en, droop_q.throttle, droop_q.hyst, droop_q.level2, droop_q.level1
      })
  );

  mvp_gated_reg #(
      .WIDTH      (DroopCalW),
      .RESET_VALUE('0)
  ) u_droop_cal (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (droop_cal_load),
      .d_i   ({droop_d.release_time, droop_d.window, droop_d.offset}),
      .q_o   ({droop_q.release_time, droop_q.window, droop_q.offset})
  );

  assign alloc_d = '{request: wdata_i[5:0], floor: wdata_i[13:8], weight: wdata_i[23:16]};

  mvp_gated_reg #(
      .WIDTH      ($bits(alloc_cfg_t)),
      .RESET_VALUE(AllocReset)
  ) u_req (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (wr_en_i && offset_i == CoreReq),
      .d_i   (alloc_d),
      .q_o   (alloc_q)
  );

  assign cfg_o       = '{droop: droop_q, alloc: alloc_q};

  // ==========================================================================
  // Sensor flags, hardware set wins over a clear
  // ==========================================================================
  assign flags_clear = wr_en_i && offset_i == CoreSensorFlags;
  assign flags_en    = flags_clear || (|sensor_flags_set_i);

  always_comb begin
    flags_d = flags_q;
    if (flags_clear) begin
      flags_d.all_ones  = flags_q.all_ones && !wdata_i[0];
      flags_d.all_zeros = flags_q.all_zeros && !wdata_i[1];
    end
    flags_d = flags_d | sensor_flags_set_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else if (flags_en) begin
      flags_q <= flags_d;
    end
  end

  // ==========================================================================
  // Droop configuration written
  // ==========================================================================
  // The strobe resets to one, so the droop units also load the reset
  // configuration in the first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      droop_written_q <= 1'b1;
    end else begin
      droop_written_q <= droop_cfg_load || droop_cal_load;
    end
  end

  assign droop_written_o = droop_written_q;

  // ==========================================================================
  // Read mux
  // ==========================================================================
  always_comb begin
    rdata_o = '0;
    unique case (offset_i)
      CoreDroopCfg: begin
        rdata_o[5:0]   = droop_q.level1;
        rdata_o[13:8]  = droop_q.level2;
        rdata_o[21:16] = droop_q.hyst;
        rdata_o[26:24] = droop_q.throttle;
        rdata_o[30]    = droop_q.l1_en;
        rdata_o[31]    = droop_q.l2_en;
      end
      CoreDroopCal: begin
        rdata_o[5:0]   = droop_q.offset;
        rdata_o[10:8]  = droop_q.window;
        rdata_o[23:16] = droop_q.release_time;
      end
      CoreReq: begin
        rdata_o[5:0]   = alloc_q.request;
        rdata_o[13:8]  = alloc_q.floor;
        rdata_o[23:16] = alloc_q.weight;
      end
      CoreSensorStatus: begin
        rdata_o[5:0]  = sensor_status_i.code;
        rdata_o[13:8] = sensor_status_i.winmin;
        rdata_o[16]   = sensor_status_i.trip.l1;
        rdata_o[17]   = sensor_status_i.trip.l2;
      end
      CoreSensorFlags: begin
        rdata_o[0] = flags_q.all_ones;
        rdata_o[1] = flags_q.all_zeros;
      end
      CoreDvfsStatus: begin
        rdata_o[5:0]   = core_dvfs_i.ack;
        rdata_o[13:8]  = core_dvfs_i.req;
        rdata_o[21:16] = core_dvfs_i.target;
        rdata_o[24]    = core_dvfs_i.pending;
        rdata_o[25]    = core_dvfs_i.timed_out;
      end
      CoreThrottleStatus: begin
        rdata_o[2:0] = throttle_status_i.level;
        rdata_o[6:4] = throttle_status_i.cause;
        rdata_o[8]   = throttle_status_i.stretch;
      end
      CoreDroopCount1: rdata_o = counters_i.droop_l1;
      CoreDroopCount2: rdata_o = counters_i.droop_l2;
      CoreResDroop:    rdata_o = RESIDENCY_EN ? counters_i.residency[SrcDroop] : '0;
      CoreResCurrent:  rdata_o = ResCurrentEn ? counters_i.residency[SrcCurrent] : '0;
      CoreResThermal:  rdata_o = RESIDENCY_EN ? counters_i.residency[SrcThermal] : '0;
      CoreResCap:      rdata_o = RESIDENCY_EN ? counters_i.residency[SrcCap] : '0;
      CoreTempStatus: begin
        rdata_o[11:0]  = core_thermal_i.temp;
        rdata_o[16]    = core_thermal_i.hot;
        rdata_o[17]    = core_thermal_i.critical;
        rdata_o[31:24] = core_thermal_i.invalid_count;
      end
      CoreSnapStatus: begin
        rdata_o[0]    = snap_status_i.stale;
        rdata_o[15:8] = snap_status_i.stale_count;
      end
      CoreActSumLo:    rdata_o = core_result_i.act_sum[31:0];
      CoreActSumHi:    rdata_o[0] = core_result_i.act_sum[32];
      CoreDynPower:    rdata_o = 32'(core_result_i.dyn_power);
      CoreLeakPower:   rdata_o = 32'(core_result_i.leak_power);
      CoreAllocStatus: rdata_o = 32'(alloc_ratio_i);
      CoreVregStatus: begin
        if (CORE_RAIL_EN) begin
          rdata_o[7:0]   = core_vreg_i.ack;
          rdata_o[15:8]  = core_vreg_i.req;
          rdata_o[23:16] = core_vreg_i.target;
          rdata_o[24]    = core_vreg_i.pending;
          rdata_o[25]    = core_vreg_i.timed_out;
        end
      end
      CoreCurrent:     rdata_o = CORE_RAIL_EN ? 32'(core_result_i.current) : '0;
      default:         rdata_o = '0;
    endcase
  end

  // Reserved write bits and results with no register here
  logic [PowerW+RatioW+7:0] unused_inputs;
  assign unused_inputs = {
    core_result_i.temp_factor,
    core_result_i.stale,
    core_result_i.ratio,
    wdata_i[29:27],
    wdata_i[15:14],
    wdata_i[7:6]
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // Hardware set wins over a clear
  `MVP_ASSERT(a_ones_set, sensor_flags_set_i.all_ones |=> flags_q.all_ones, clk_i, rst_ni)
  `MVP_ASSERT(a_zeros_set, sensor_flags_set_i.all_zeros |=> flags_q.all_zeros, clk_i, rst_ni)

endmodule
