// ============================================================================
// mvp_pkg.sv : shared types, formats and register map
// ============================================================================

package mvp_pkg;

  // --------------------------------------------------------------------------
  // Block sizes
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned MaxCores       = 16;
  localparam int unsigned CoreIdxW       = 4;
  localparam int unsigned IntervalCycles = 575;
  localparam int unsigned CycleW         = 10;
  localparam int unsigned NumEvents      = 24;
  localparam int unsigned EventIdxW      = 5;
  localparam int unsigned SensorW        = 63;
  localparam int unsigned NumRatios      = 64;
  localparam int unsigned NumSources     = 4;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Number formats
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned RatioW     = 6;
  localparam int unsigned VcodeW     = 8;
  localparam int unsigned ThrottleW  = 3;
  localparam int unsigned DroopCodeW = 6;
  localparam int unsigned TempW      = 8;
  localparam int unsigned TempFracW  = 4;
  localparam int unsigned CountW     = 16;
  localparam int unsigned WeightW    = 12;
  localparam int unsigned ActSumW    = 33;
  localparam int unsigned PowerW     = 20;
  localparam int unsigned PowerFracW = 8;
  localparam int unsigned CurrentW   = 20;
  localparam int unsigned EnergyW    = 64;
  localparam int unsigned CounterW   = 32;
  localparam int unsigned EvalArgW   = 16;
  localparam int unsigned EvalResW   = 17;
  localparam int unsigned EvalTagW   = 4;
  // verilog_format: on

  // verilog_format: off
  typedef logic [RatioW-1:0]          ratio_t;
  typedef logic [VcodeW-1:0]          vcode_t;
  typedef logic [ThrottleW-1:0]       throttle_t;
  typedef logic [DroopCodeW-1:0]      droop_code_t;
  typedef logic [SensorW-1:0]         sensor_code_t;
  typedef logic [TempW-1:0]           temp_t;
  typedef logic [TempW+TempFracW-1:0] temp_filt_t;
  typedef logic [CountW-1:0]          event_count_t;
  typedef logic [WeightW-1:0]         weight_t;
  typedef logic [ActSumW-1:0]         act_sum_t;
  typedef logic [PowerW-1:0]          power_t;
  typedef logic [CurrentW-1:0]        current_t;
  typedef logic [EnergyW-1:0]         energy_t;
  typedef logic [CounterW-1:0]        counter_t;
  typedef logic [CycleW-1:0]          cycle_t;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Reset values of the operating point
  // --------------------------------------------------------------------------
  // Reset table: code(r) = VfResetBase + VfResetStep * r, 0.50 V plus 10 mV per ratio step
  // verilog_format: off
  localparam int unsigned VfResetBase = 100;
  localparam int unsigned VfResetStep = 2;
  localparam vcode_t GuardReset       = 8'd4;
  localparam vcode_t VmaxReset        = 8'd240;
  localparam vcode_t HeadroomReset    = 8'd8;
  localparam ratio_t RatioMinReset    = 6'd8;
  localparam ratio_t BootRatio        = RatioMinReset;
  localparam vcode_t BootVcode        = vcode_t'(VfResetBase + VfResetStep * BootRatio) + GuardReset;
  // verilog_format: on

  // Per-core rails: core codes of the resynchronization and the rail's boot
  // code above the boot core code
  // verilog_format: off
  localparam vcode_t ResyncCoreVcode = VmaxReset - HeadroomReset;
  localparam vcode_t BootRailVcode   = BootVcode + HeadroomReset;
  // verilog_format: on

  function automatic vcode_t boot_rail_vcode(input bit core_rail_en);
    return core_rail_en ? BootRailVcode : BootVcode;
  endfunction

  // --------------------------------------------------------------------------
  // Throttle sources, in priority order
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CauseNone    = 3'd0,
    CauseDroop   = 3'd1,
    CauseCurrent = 3'd2,
    CauseThermal = 3'd3,
    CauseCap     = 3'd4
  } cause_e;

  typedef enum logic [1:0] {
    SrcDroop   = 2'd0,
    SrcCurrent = 2'd1,
    SrcThermal = 2'd2,
    SrcCap     = 2'd3
  } source_e;

  // --------------------------------------------------------------------------
  // Shadow groups
  // --------------------------------------------------------------------------
  typedef vcode_t [NumRatios-1:0] vf_table_t;

  // HEADROOM is zero in builds without per-core rails
  typedef struct packed {
    vcode_t    headroom;
    vf_table_t codes;
    vcode_t    guard;
    vcode_t    vmax;
    ratio_t    ratio_min;
  } vf_group_t;

  typedef weight_t [NumEvents-1:0] weights_t;

  typedef struct packed {
    logic [15:0] kp;
    logic [15:0] ki;
  } pi_gain_t;

  typedef struct packed {
    power_t   short_limit;
    power_t   long_limit;
    temp_t    thermal_limit;
    current_t peak_current;
    current_t current_hyst;
    power_t   budget_max;
    pi_gain_t short_gain;
    pi_gain_t long_gain;
    pi_gain_t thermal_gain;
    power_t   short_margin;
    power_t   long_margin;
    temp_t    thermal_margin;
  } limit_group_t;

  typedef enum logic [1:0] {
    GroupVf      = 2'd0,
    GroupWeights = 2'd1,
    GroupLimits  = 2'd2
  } group_e;

  // --------------------------------------------------------------------------
  // Configuration, global
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [5:0] first_beat_timeout;
    logic [5:0] stall_limit;
    logic [2:0] temp_filter_shift;
  } telem_cfg_t;

  typedef struct packed {
    temp_t      hot;
    temp_t      critical;
    throttle_t  hot_throttle;
    logic [3:0] hot_hyst;
  } thermal_cfg_t;

  typedef struct packed {
    power_t      l0;
    logic [15:0] coef_t;
    logic [15:0] coef_v;
    temp_t       t0;
    vcode_t      v0;
  } leak_cfg_t;

  typedef struct packed {
    logic [4:0]  short_shift;
    logic [4:0]  long_shift;
    logic [15:0] power_scale;
  } window_cfg_t;

  typedef struct packed {
    logic         lock;
    logic         auto_mode;
    logic [7:0]   period_m1;
    logic [15:0]  reg_timeout;
    logic [15:0]  clk_timeout;
    logic [15:0]  core_timeout;
    logic [7:0]   dwell;
    throttle_t    current_level;
    logic         clear_droop_counts;
    logic         clear_residency;
    telem_cfg_t   telem;
    thermal_cfg_t thermal;
    leak_cfg_t    leak;
    window_cfg_t  window;
  } pcu_cfg_t;

  // --------------------------------------------------------------------------
  // Configuration, per core
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic        l2_en;
    logic        l1_en;
    throttle_t   throttle;
    droop_code_t hyst;
    droop_code_t level2;
    droop_code_t level1;
    logic [7:0]  release_time;
    logic [2:0]  window;
    logic [5:0]  offset;
  } droop_cfg_t;

  typedef struct packed {
    ratio_t     request;
    ratio_t     floor;
    logic [7:0] weight;
  } alloc_cfg_t;

  typedef struct packed {
    droop_cfg_t droop;
    alloc_cfg_t alloc;
  } core_cfg_t;

  // --------------------------------------------------------------------------
  // Droop path
  // --------------------------------------------------------------------------
  // Stage-one bits: one means the corrected code is above the position
  typedef struct packed {
    logic l2_release;
    logic l2_trip;
    logic l1_release;
    logic l1_trip;
  } droop_bits_t;

  typedef struct packed {
    logic l2;
    logic l1;
  } droop_trip_t;

  typedef struct packed {
    droop_code_t code;
    droop_code_t winmin;
    droop_trip_t trip;
  } sensor_status_t;

  typedef struct packed {
    logic all_ones;
    logic all_zeros;
  } sensor_flags_t;

  typedef struct packed {
    throttle_t level;
    cause_e    cause;
    logic      stretch;
  } throttle_status_t;

  typedef struct packed {
    counter_t                  droop_l1;
    counter_t                  droop_l2;
    counter_t [NumSources-1:0] residency;
  } arb_counters_t;

  // --------------------------------------------------------------------------
  // DVFS sequencer
  // --------------------------------------------------------------------------
  typedef struct packed {
    ratio_t ack;
    ratio_t req;
    ratio_t target;
    logic   pending;
    logic   timed_out;
  } core_dvfs_t;

  typedef struct packed {
    vcode_t ack;
    vcode_t req;
    vcode_t target;
    logic   pending;
    logic   boot_done;
    logic   adopting;
  } rail_dvfs_t;

  // Core regulator of one core
  typedef struct packed {
    vcode_t ack;
    vcode_t req;
    vcode_t target;
    logic   pending;
    logic   timed_out;
  } core_vreg_t;

  typedef struct packed {ratio_t [MaxCores-1:0] ratio;} target_set_t;

  // --------------------------------------------------------------------------
  // Interval path
  // --------------------------------------------------------------------------
  // Fixed points of the interval schedule
  // verilog_format: off
  localparam cycle_t DrainDeadline = 10'd520;
  localparam cycle_t WindowCycle   = 10'd560;
  // verilog_format: on

  // Drained beat; last marks the 24th beat of a complete snapshot
  typedef struct packed {
    logic [CoreIdxW-1:0]  core;
    logic [EventIdxW-1:0] event_idx;
    event_count_t         count;
    logic                 last;
  } snap_beat_t;

  typedef struct packed {
    temp_filt_t temp;
    logic       hot;
    logic       critical;
    logic [7:0] invalid_count;
  } core_thermal_t;

  typedef struct packed {
    logic       stale;
    logic [7:0] stale_count;
  } snap_status_t;

  // Estimator result of one core
  typedef struct packed {
    act_sum_t act_sum;
    power_t   dyn_power;
    logic     stale;
    ratio_t   ratio;
  } core_est_t;

  // Dynamic power of one core, streamed to leakage and current
  typedef struct packed {
    logic [CoreIdxW-1:0] core;
    power_t              power;
  } core_power_t;

  // Current and temperature factor are zero without per-core rails
  typedef struct packed {
    act_sum_t act_sum;
    power_t   dyn_power;
    power_t   leak_power;
    current_t current;
    power_t   temp_factor;
    logic     stale;
    ratio_t   ratio;
  } core_result_t;

  // Copied at the end of the last interval of a control period
  typedef struct packed {
    core_result_t [MaxCores-1:0] core;
    power_t                      pkg_power;
    current_t                    pkg_current;
    power_t                      short_avg;
    power_t                      long_avg;
    temp_filt_t                  max_temp;
    vcode_t                      rail;
    vcode_t                      rail_floor;
  } held_set_t;

  typedef struct packed {
    power_t     pkg_power;
    current_t   pkg_current;
    power_t     short_avg;
    power_t     long_avg;
    energy_t    energy;
    power_t     budget;
    power_t     granted_sum;
    power_t     min_feasible;
    throttle_t  cap_level;
    logic [1:0] limiting_loop;
    logic       current_throttle;
    temp_filt_t max_temp;
    cycle_t     busy_end;
  } pkg_result_t;

  // --------------------------------------------------------------------------
  // Function evaluator
  // --------------------------------------------------------------------------
  typedef enum logic {
    FuncExp2  = 1'b0,
    FuncRecip = 1'b1
  } func_e;

  // verilog_format: off
  localparam int unsigned EvalClients = 2;
  localparam int unsigned ClientLeak  = 0;
  localparam int unsigned ClientAlloc = 1;
  // verilog_format: on

  typedef struct packed {
    func_e               func;
    logic [EvalArgW-1:0] arg;
    logic [EvalTagW-1:0] tag;
  } eval_req_t;

  typedef struct packed {
    logic                client;
    logic [EvalTagW-1:0] tag;
    logic [EvalResW-1:0] result;
  } eval_rsp_t;

  // --------------------------------------------------------------------------
  // Status register bits
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned StatusW         = 12;
  localparam int unsigned StVfTableErr    = 0;
  localparam int unsigned StRegFault      = 1;
  localparam int unsigned StClkFault      = 2;
  localparam int unsigned StDroop         = 3;
  localparam int unsigned StSensor        = 4;
  localparam int unsigned StHot           = 5;
  localparam int unsigned StCritical      = 6;
  localparam int unsigned StStale         = 7;
  localparam int unsigned StFloorConflict = 8;
  localparam int unsigned StCurrent       = 9;
  localparam int unsigned StCap           = 10;
  localparam int unsigned StCoreFault     = 11;
  // verilog_format: on

  typedef logic [StatusW-1:0] status_t;

  // --------------------------------------------------------------------------
  // Register map, byte offsets
  // --------------------------------------------------------------------------
  localparam int unsigned AddrW = 12;
  typedef logic [AddrW-1:0] addr_t;

  // verilog_format: off
  localparam addr_t RegId           = 12'h000;
  localparam addr_t RegCtrl         = 12'h004;
  localparam addr_t RegCommit       = 12'h008;
  localparam addr_t RegPeriod       = 12'h00C;
  localparam addr_t RegStatus       = 12'h010;
  localparam addr_t RegIrqEn        = 12'h014;
  localparam addr_t RegCounterClear = 12'h018;
  localparam addr_t RegTime         = 12'h01C;
  localparam addr_t RegDvfsTimeout  = 12'h020;
  localparam addr_t RegRailStatus   = 12'h024;
  localparam addr_t RegThrottleCfg  = 12'h028;
  localparam addr_t RegTelemCfg     = 12'h02C;
  localparam addr_t RegThermalCfg   = 12'h030;
  localparam addr_t RegLeakL0       = 12'h034;
  localparam addr_t RegLeakCoef     = 12'h038;
  localparam addr_t RegLeakRef      = 12'h03C;
  localparam addr_t RegWindowCfg    = 12'h040;
  localparam addr_t RegVregTimeout  = 12'h044;
  localparam addr_t RegVregFault    = 12'h048;
  // verilog_format: on

  // verilog_format: off
  localparam addr_t RegPkgPower       = 12'h080;
  localparam addr_t RegPkgCurrent     = 12'h084;
  localparam addr_t RegShortAvg       = 12'h088;
  localparam addr_t RegLongAvg        = 12'h08C;
  localparam addr_t RegEnergyLo       = 12'h090;
  localparam addr_t RegEnergyHi       = 12'h094;
  localparam addr_t RegBudget         = 12'h098;
  localparam addr_t RegGrantedSum     = 12'h09C;
  localparam addr_t RegMinFeasible    = 12'h0A0;
  localparam addr_t RegCapStatus      = 12'h0A4;
  localparam addr_t RegMaxTemp        = 12'h0A8;
  localparam addr_t RegIntervalStatus = 12'h0AC;
  // verilog_format: on

  // Limit group: shadow at 0x100, active copy at 0x140
  // verilog_format: off
  localparam addr_t RegLimitShadow   = 12'h100;
  localparam addr_t RegLimitActive   = 12'h140;
  localparam int unsigned LimitWords = 12;
  localparam addr_t LimShortLimit    = 12'h000;
  localparam addr_t LimLongLimit     = 12'h004;
  localparam addr_t LimThermalLimit  = 12'h008;
  localparam addr_t LimPeakCurrent   = 12'h00C;
  localparam addr_t LimCurrentHyst   = 12'h010;
  localparam addr_t LimBudgetMax     = 12'h014;
  localparam addr_t LimShortGain     = 12'h018;
  localparam addr_t LimLongGain      = 12'h01C;
  localparam addr_t LimThermalGain   = 12'h020;
  localparam addr_t LimShortMargin   = 12'h024;
  localparam addr_t LimLongMargin    = 12'h028;
  localparam addr_t LimThermalMargin = 12'h02C;
  // verilog_format: on

  // V/F group: table words and VF_CFG, shadow at 0x200, active copy at 0x280
  // verilog_format: off
  localparam addr_t RegVfShadow    = 12'h200;
  localparam addr_t RegVfCfgShadow = 12'h240;
  localparam addr_t RegVfActive    = 12'h280;
  localparam addr_t RegVfCfgActive = 12'h2C0;
  localparam int unsigned VfWords  = NumRatios / 4;
  // verilog_format: on

  // Event weights: shadow at 0x300, active copy at 0x380
  // verilog_format: off
  localparam addr_t RegWeightShadow = 12'h300;
  localparam addr_t RegWeightActive = 12'h380;
  // verilog_format: on

  // Per-core blocks
  // verilog_format: off
  localparam addr_t RegCoreBase        = 12'h800;
  localparam int unsigned CoreStride   = 32'h080;
  localparam addr_t CoreDroopCfg       = 12'h000;
  localparam addr_t CoreDroopCal       = 12'h004;
  localparam addr_t CoreReq            = 12'h008;
  localparam addr_t CoreSensorStatus   = 12'h010;
  localparam addr_t CoreSensorFlags    = 12'h014;
  localparam addr_t CoreDvfsStatus     = 12'h018;
  localparam addr_t CoreThrottleStatus = 12'h01C;
  localparam addr_t CoreDroopCount1    = 12'h020;
  localparam addr_t CoreDroopCount2    = 12'h024;
  localparam addr_t CoreResDroop       = 12'h028;
  localparam addr_t CoreResCurrent     = 12'h02C;
  localparam addr_t CoreResThermal     = 12'h030;
  localparam addr_t CoreResCap         = 12'h034;
  localparam addr_t CoreTempStatus     = 12'h038;
  localparam addr_t CoreSnapStatus     = 12'h03C;
  localparam addr_t CoreActSumLo       = 12'h040;
  localparam addr_t CoreActSumHi       = 12'h044;
  localparam addr_t CoreDynPower       = 12'h048;
  localparam addr_t CoreLeakPower      = 12'h04C;
  localparam addr_t CoreAllocStatus    = 12'h050;
  localparam addr_t CoreVregStatus     = 12'h054;
  localparam addr_t CoreCurrent        = 12'h058;
  // verilog_format: on

  // verilog_format: off
  localparam logic [15:0] IdMagic  = 16'h4D56;
  localparam logic [3:0] IdVersion = 4'd2;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Budget exchange messages
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned ExchTypeW     = 2;
  localparam int unsigned ExchEpochW    = 3;
  localparam int unsigned ExchTileW     = 4;
  localparam int unsigned ExchUnitsW    = 10;
  localparam int unsigned ExchFloorSumW = 14;
  localparam int unsigned ExchShiftW    = 4;
  localparam int unsigned ExchPayloadW  = 23;
  localparam int unsigned ExchMsgW      = 32;
  // verilog_format: on

  // verilog_format: off
  typedef logic [ExchEpochW-1:0]    exch_epoch_t;
  typedef logic [ExchTileW-1:0]     exch_tile_t;
  typedef logic [ExchUnitsW-1:0]    exch_units_t;
  typedef logic [ExchFloorSumW-1:0] exch_floor_sum_t;
  typedef logic [ExchShiftW-1:0]    exch_shift_t;
  // verilog_format: on

  // Type 0 is never sent, so an all-zero word is an unknown message
  typedef enum logic [ExchTypeW-1:0] {
    ExchUnknown    = 2'd0,
    ExchToken      = 2'd1,
    ExchResync     = 2'd2,
    ExchTokenFloor = 2'd3
  } exch_type_e;

  // TOKEN payload. In a floor token the pool is zero and the level field
  // carries the floor shift in its low bits.
  typedef struct packed {
    exch_units_t pool;
    exch_units_t level;
    logic        resync_request;
    logic        shortfall;
    logic        capped;
  } exch_token_t;

  typedef struct packed {
    logic [ExchPayloadW-ExchFloorSumW-2:0] reserved;
    exch_floor_sum_t                       floor_sum;
    logic                                  duplicate;
  } exch_resync_t;

  typedef struct packed {
    exch_type_e              kind;
    exch_epoch_t             epoch;
    exch_tile_t              master;
    logic [ExchPayloadW-1:0] payload;
  } exch_msg_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic vf_table_t vf_reset_table();
    vf_table_t codes;
    for (int r = 0; r < NumRatios; r++) begin
      codes[r] = vcode_t'(VfResetBase + VfResetStep * r);
    end
    return codes;
  endfunction

  function automatic vf_group_t vf_reset_group(input bit core_rail_en = 1'b0);
    vf_group_t group;
    group.headroom  = core_rail_en ? HeadroomReset : '0;
    group.codes     = vf_reset_table();
    group.guard     = GuardReset;
    group.vmax      = VmaxReset;
    group.ratio_min = RatioMinReset;
    return group;
  endfunction

  // Every entry at or above the one before it
  function automatic logic vf_rising(vf_table_t codes);
    for (int r = 0; r + 1 < NumRatios; r++) begin
      if (codes[r+1] < codes[r]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

endpackage
