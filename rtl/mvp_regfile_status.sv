// ============================================================================
// mvp_regfile_status.sv : status, interrupt and read multiplexer
// ============================================================================

module mvp_regfile_status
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

    // Accepted write and first read cycle, registered address
    input  logic         wr_en_i,
    input  logic         rd_first_i,
    input  addr_t        addr_i,
    input  logic  [31:0] wdata_i,
    output logic  [31:0] rdata_o,

    // Timebase
    input logic [ 7:0] period_index_i,
    input logic [15:0] interval_count_i,

    // Words of the other register blocks
    input pcu_cfg_t                         cfg_i,
    input group_set_t                       pending_i,
    input logic       [         31:0]       group_rdata_i,
    input logic       [NUM_CORES-1:0][31:0] core_rdata_i,

    // Results
    input rail_dvfs_t  rail_dvfs_i,
    input pkg_result_t pkg_result_i,

    // Status and interrupt
    input  status_t                 status_set_i,
    input  logic                    vf_refuse_i,
    output status_t                 status_o,
    input  logic    [NUM_CORES-1:0] vreg_fault_set_i,
    output logic    [NUM_CORES-1:0] vreg_fault_o,
    output logic                    irq_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  // STATUS and IRQ_EN bits present in this build
  // verilog_format: off
  localparam status_t CurrentBit = CURRENT_LIMIT_EN ? '0 : status_t'(1) << StCurrent;
  localparam status_t CoreBit    = CORE_RAIL_EN ? '0 : status_t'(1) << StCoreFault;
  localparam status_t StatusMask = ~(CurrentBit | CoreBit);
  // verilog_format: on

  // ==========================================================================
  // Signals
  // ==========================================================================
  status_t                 status_q;
  status_t                 status_d;
  logic                    status_en;
  status_t                 irq_en_q;
  logic                    irq_q;
  logic    [         31:0] energy_hi_q;
  logic    [NUM_CORES-1:0] vreg_fault;

  logic    [ CoreIdxW-1:0] core_sel;
  logic    [         31:0] core_word;
  logic    [         31:0] rdata_raw;

  // ==========================================================================
  // Status and interrupt
  // ==========================================================================
  always_comb begin
    status_d = status_q;
    if (wr_en_i && addr_i == RegStatus) begin
      status_d = status_q & ~status_t'(wdata_i);
    end
    status_d[StVfTableErr] = status_d[StVfTableErr] || vf_refuse_i;
    status_d               = (status_d | status_set_i) & StatusMask;
  end

  assign status_en = (wr_en_i && addr_i == RegStatus) || vf_refuse_i || (|status_set_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else if (status_en) begin
      status_q <= status_d;
    end
  end

  mvp_gated_reg #(
      .WIDTH      (StatusW),
      .RESET_VALUE('0)
  ) u_irq_en (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (wr_en_i && addr_i == RegIrqEn),
      .d_i   (status_t'(wdata_i) & StatusMask),
      .q_o   (irq_en_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(status_q & irq_en_q);
    end
  end

  assign status_o = status_q;
  assign irq_o    = irq_q;

  // ==========================================================================
  // Core regulator faults
  // ==========================================================================
  // One bit per core, and a hardware set wins over a clear
  if (CORE_RAIL_EN) begin : g_vreg_fault
    logic                 fault_clear;
    logic [NUM_CORES-1:0] fault_d;
    logic [NUM_CORES-1:0] fault_q;

    assign fault_clear = wr_en_i && addr_i == RegVregFault;

    always_comb begin
      fault_d = fault_q;
      if (fault_clear) begin
        fault_d = fault_q & ~wdata_i[NUM_CORES-1:0];
      end
      fault_d = fault_d | vreg_fault_set_i;
    end

    mvp_gated_reg #(
        .WIDTH      (NUM_CORES),
        .RESET_VALUE('0)
    ) u_vreg_fault (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (fault_clear || (|vreg_fault_set_i)),
        .d_i   (fault_d),
        .q_o   (fault_q)
    );

    assign vreg_fault = fault_q;

    `MVP_ASSERT(a_vreg_set_wins, |vreg_fault_set_i |=> (~fault_q & $past(vreg_fault_set_i)) == '0,
                clk_i, rst_ni)
  end else begin : g_no_vreg_fault
    assign vreg_fault = '0;
  end

  assign vreg_fault_o = vreg_fault;

  // ==========================================================================
  // Energy capture
  // ==========================================================================
  // Energy high half, captured by a read of the low half
  mvp_gated_reg #(
      .WIDTH      (32),
      .RESET_VALUE('0)
  ) u_energy_hi (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (rd_first_i && addr_i == RegEnergyLo),
      .d_i   (pkg_result_i.energy[63:32]),
      .q_o   (energy_hi_q)
  );

  // ==========================================================================
  // Read mux
  // ==========================================================================
  assign core_sel = addr_i[10:7];

  always_comb begin
    core_word = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (32'(core_sel) == core) begin
        core_word = core_rdata_i[core];
      end
    end
  end

  always_comb begin
    rdata_raw = '0;
    if (addr_i[11]) begin
      rdata_raw = core_word;
    end else begin
      rdata_raw = group_rdata_i;
      unique case (addr_i)
        RegId: begin
          rdata_raw[31:16] = IdMagic;
          rdata_raw[15:12] = IdVersion;
          rdata_raw[10]    = CORE_RAIL_EN;
          rdata_raw[9]     = RESIDENCY_EN;
          rdata_raw[8]     = CURRENT_LIMIT_EN;
          rdata_raw[4:0]   = 5'(NUM_CORES);
        end
        RegCtrl: begin
          rdata_raw[0] = cfg_i.lock;
          rdata_raw[1] = cfg_i.auto_mode;
        end
        RegCommit:         rdata_raw = 32'(pending_i);
        RegPeriod:         rdata_raw[7:0] = cfg_i.period_m1;
        RegStatus:         rdata_raw = 32'(status_q);
        RegIrqEn:          rdata_raw = 32'(irq_en_q);
        RegTime: begin
          rdata_raw[7:0]   = period_index_i;
          rdata_raw[31:16] = interval_count_i;
        end
        RegDvfsTimeout:    rdata_raw = {cfg_i.clk_timeout, cfg_i.reg_timeout};
        RegRailStatus: begin
          rdata_raw[7:0]   = rail_dvfs_i.ack;
          rdata_raw[15:8]  = rail_dvfs_i.req;
          rdata_raw[23:16] = rail_dvfs_i.target;
          rdata_raw[24]    = rail_dvfs_i.pending;
          rdata_raw[25]    = rail_dvfs_i.boot_done;
          rdata_raw[26]    = rail_dvfs_i.adopting;
        end
        RegThrottleCfg: begin
          rdata_raw[7:0]  = cfg_i.dwell;
          rdata_raw[10:8] = cfg_i.current_level;
        end
        RegTelemCfg: begin
          rdata_raw[5:0]   = cfg_i.telem.first_beat_timeout;
          rdata_raw[13:8]  = cfg_i.telem.stall_limit;
          rdata_raw[18:16] = cfg_i.telem.temp_filter_shift;
        end
        RegThermalCfg: begin
          rdata_raw[7:0]   = cfg_i.thermal.hot;
          rdata_raw[15:8]  = cfg_i.thermal.critical;
          rdata_raw[18:16] = cfg_i.thermal.hot_throttle;
          rdata_raw[27:24] = cfg_i.thermal.hot_hyst;
        end
        RegLeakL0:         rdata_raw = 32'(cfg_i.leak.l0);
        RegLeakCoef:       rdata_raw = {cfg_i.leak.coef_v, cfg_i.leak.coef_t};
        RegLeakRef:        rdata_raw[15:0] = {cfg_i.leak.v0, cfg_i.leak.t0};
        RegWindowCfg: begin
          rdata_raw[4:0]   = cfg_i.window.short_shift;
          rdata_raw[12:8]  = cfg_i.window.long_shift;
          rdata_raw[31:16] = cfg_i.window.power_scale;
        end
        RegVregTimeout:    rdata_raw[15:0] = cfg_i.core_timeout;
        RegVregFault:      rdata_raw = 32'(vreg_fault);
        RegPkgPower:       rdata_raw = 32'(pkg_result_i.pkg_power);
        RegPkgCurrent:     rdata_raw = 32'(pkg_result_i.pkg_current);
        RegShortAvg:       rdata_raw = 32'(pkg_result_i.short_avg);
        RegLongAvg:        rdata_raw = 32'(pkg_result_i.long_avg);
        RegEnergyLo:       rdata_raw = pkg_result_i.energy[31:0];
        RegEnergyHi:       rdata_raw = energy_hi_q;
        RegBudget:         rdata_raw = 32'(pkg_result_i.budget);
        RegGrantedSum:     rdata_raw = 32'(pkg_result_i.granted_sum);
        RegMinFeasible:    rdata_raw = 32'(pkg_result_i.min_feasible);
        RegCapStatus: begin
          rdata_raw[2:0] = pkg_result_i.cap_level;
          rdata_raw[5:4] = pkg_result_i.limiting_loop;
          rdata_raw[8]   = pkg_result_i.current_throttle && CURRENT_LIMIT_EN;
        end
        RegMaxTemp:        rdata_raw = 32'(pkg_result_i.max_temp);
        RegIntervalStatus: rdata_raw = 32'(pkg_result_i.busy_end);
        default:           ;
      endcase
    end
  end

  assign rdata_o = rdata_raw;

  // Write bits above STATUS, and the write-only counter clears
  logic [33-StatusW:0] unused_inputs;
  assign unused_inputs = {cfg_i.clear_droop_counts, cfg_i.clear_residency, wdata_i[31:StatusW]};

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // Bits outside the build stay clear
  `MVP_ASSERT(a_status_in_build, (status_q & ~StatusMask) == '0, clk_i, rst_ni)
  `MVP_ASSERT(a_irq_en_in_build, (irq_en_q & ~StatusMask) == '0, clk_i, rst_ni)

  // Hardware set wins over a clear
  `MVP_ASSERT(a_set_wins, status_set_i != '0 |=> (~status_q & $past(status_set_i)
                          & StatusMask) == '0, clk_i, rst_ni)

  // Interrupt follows the enabled status
  `MVP_ASSERT(a_irq_follows, irq_q == $past(|(status_q & irq_en_q)), clk_i, rst_ni)

  // ==========================================================================
  // Cover points
  // ==========================================================================
`ifndef SYNTHESIS
  logic cover_energy_read;

  assign cover_energy_read = rd_first_i && ((addr_i == RegEnergyLo) || (addr_i == RegEnergyHi));

  // Refused V/F commit
  `MVP_COVER(c_vf_commit_refused, status_q[StVfTableErr] && !$past(status_q[StVfTableErr]), clk_i,
             rst_ni)

  // Status set by the design in the cycle software clears it
  `MVP_COVER(c_status_set_and_clear,
             wr_en_i && (addr_i == RegStatus) && ((status_set_i & status_t'(wdata_i)) != '0),
             clk_i, rst_ni)
  `MVP_COVER(c_irq_raised, $rose(irq_o), clk_i, rst_ni)
  `MVP_COVER(
      c_vreg_set_and_clear,
      wr_en_i && (addr_i == RegVregFault) && ((vreg_fault_set_i & wdata_i[NUM_CORES-1:0]) != '0),
      clk_i, rst_ni)

  // An energy read as the energy moves
  `MVP_COVER(c_energy_read_race, cover_energy_read && (pkg_result_i.energy != $past
             (pkg_result_i.energy)), clk_i, rst_ni)
`endif

endmodule
