// ============================================================================
// mvp_fv_droop_top.sv : droop latency properties on the top level
// ============================================================================

module mvp_fv_droop_top
  import mvp_pkg::*;
  import mvp_fv_pkg::*;
#(
    parameter int unsigned NUM_CORES = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        apb_psel_i,
    input logic        apb_penable_i,
    input logic        apb_pwrite_i,
    input addr_t       apb_paddr_i,
    input logic [31:0] apb_pwdata_i,
    input logic [ 3:0] apb_pstrb_i,
    input logic [ 2:0] apb_pprot_i,

    input sensor_code_t [NUM_CORES-1:0] droop_code_i,
    input temp_t        [NUM_CORES-1:0] temp_code_i,
    input logic         [NUM_CORES-1:0] temp_valid_i,

    input logic         [NUM_CORES-1:0] snap_valid_i,
    input event_count_t [NUM_CORES-1:0] snap_count_i,
    input logic         [NUM_CORES-1:0] snap_last_i,

    input logic [NUM_CORES-1:0] ratio_ack_i,
    input logic                 rail_ack_i
);

  localparam int unsigned LatencyCycles = 3;

  // DROOP_CFG and DROOP_CAL as software sees them
  typedef struct packed {
    logic        l2_en;
    logic        l1_en;
    logic [2:0]  reserved_29;
    throttle_t   throttle;
    logic [1:0]  reserved_22;
    droop_code_t hyst;
    logic [1:0]  reserved_14;
    droop_code_t level2;
    logic [1:0]  reserved_6;
    droop_code_t level1;
  } cfg_word_t;

  typedef struct packed {
    logic [7:0]  reserved_24;
    logic [7:0]  release_time;
    logic [4:0]  reserved_11;
    logic [2:0]  window;
    logic [1:0]  reserved_6;
    logic [5:0]  offset;
  } cal_word_t;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic         [         31:0] apb_prdata;
  logic                         apb_pready;
  logic                         apb_pslverr;
  logic         [NUM_CORES-1:0] snap_req;
  logic         [NUM_CORES-1:0] snap_ready;
  logic         [NUM_CORES-1:0] stretch;
  throttle_t    [NUM_CORES-1:0] throttle;
  ratio_t       [NUM_CORES-1:0] ratio;
  logic         [NUM_CORES-1:0] ratio_req;
  vcode_t                       rail_vcode;
  logic                         rail_req;
  logic                         irq;
  logic                         shutdown_req;

  mvp_pcu #(
      .NUM_CORES       (NUM_CORES),
      .CURRENT_LIMIT_EN(1'b1),
      .RESIDENCY_EN    (1'b1),
      .CORE_RAIL_EN    (1'b0)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .apb_psel_i    (apb_psel_i),
      .apb_penable_i (apb_penable_i),
      .apb_pwrite_i  (apb_pwrite_i),
      .apb_paddr_i   (apb_paddr_i),
      .apb_pwdata_i  (apb_pwdata_i),
      .apb_pstrb_i   (apb_pstrb_i),
      .apb_pprot_i   (apb_pprot_i),
      .apb_prdata_o  (apb_prdata),
      .apb_pready_o  (apb_pready),
      .apb_pslverr_o (apb_pslverr),
      .droop_code_i  (droop_code_i),
      .temp_code_i   (temp_code_i),
      .temp_valid_i  (temp_valid_i),
      .snap_req_o    (snap_req),
      .snap_valid_i  (snap_valid_i),
      .snap_ready_o  (snap_ready),
      .snap_count_i  (snap_count_i),
      .snap_last_i   (snap_last_i),
      .stretch_o     (stretch),
      .throttle_o    (throttle),
      .ratio_o       (ratio),
      .ratio_req_o   (ratio_req),
      .ratio_ack_i   (ratio_ack_i),
      .rail_vcode_o  (rail_vcode),
      .rail_req_o    (rail_req),
      .rail_ack_i    (rail_ack_i),
      .core_vcode_o  (),
      .core_vreq_o   (),
      .core_vack_i   ('0),
      .irq_o         (irq),
      .shutdown_req_o(shutdown_req)
  );

  // ==========================================================================
  // APB master rules
  // ==========================================================================
  // Unused here, because only the invariant run assumes a single reset
  logic rst_seen;

  mvp_fv_apb_rules u_apb_rules (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .apb_psel_i   (apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i (apb_pwrite_i),
      .apb_paddr_i  (apb_paddr_i),
      .apb_pwdata_i (apb_pwdata_i),
      .apb_pstrb_i  (apb_pstrb_i),
      .apb_pprot_i  (apb_pprot_i),
      .apb_pready_i (apb_pready),
      .rst_seen_o   (rst_seen)
  );

`ifdef FORMAL
  // Proofs start in reset
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  m_reset_first: assume property (@(posedge clk_i) !first_cycle_q || !rst_ni);
`endif

  // ==========================================================================
  // Register model
  // ==========================================================================
  logic lock_q;
  logic write_done;

  assign write_done = apb_psel_i && apb_penable_i && apb_pready && apb_pwrite_i
      && apb_pstrb_i == 4'hF && !lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
    end else if (write_done && apb_paddr_i == RegCtrl && apb_pwdata_i[0]) begin
      lock_q <= 1'b1;
    end
  end

  a_model_lock: assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_q == u_dut.u_regfile.u_config.lock_q);

  // Per-core DROOP_CFG and DROOP_CAL words
  cfg_word_t [NUM_CORES-1:0] droop_cfg_q;
  cal_word_t [NUM_CORES-1:0] droop_cal_q;
  cfg_word_t [NUM_CORES-1:0] applied_cfg_q;
  cal_word_t [NUM_CORES-1:0] applied_cal_q;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_regs
    localparam addr_t CoreBase = RegCoreBase + addr_t'(CoreStride * core);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        droop_cfg_q[core] <= '0;
        droop_cal_q[core] <= '0;
      end else if (write_done) begin
        if (apb_paddr_i == CoreBase + CoreDroopCfg) begin
          droop_cfg_q[core] <= cfg_word_t'(apb_pwdata_i);
        end
        if (apb_paddr_i == CoreBase + CoreDroopCal) begin
          droop_cal_q[core] <= cal_word_t'(apb_pwdata_i);
        end
      end
    end

    // A write applies from the second sample after its access cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        applied_cfg_q[core] <= '0;
        applied_cal_q[core] <= '0;
      end else begin
        applied_cfg_q[core] <= droop_cfg_q[core];
        applied_cal_q[core] <= droop_cal_q[core];
      end
    end
  end

  // ==========================================================================
  // Trip reference
  // ==========================================================================

  logic      [NUM_CORES-1:0]                    trip_any;
  throttle_t [NUM_CORES-1:0]                    trip_level;
  logic      [NUM_CORES-1:0][LatencyCycles-1:0] expect_stretch_q;
  throttle_t [NUM_CORES-1:0][LatencyCycles-1:0] expect_level_q;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_expect
    logic l1_trip;
    logic l2_trip;

    cfg_word_t cfg;
    cal_word_t cal;

    assign cfg = applied_cfg_q[core];
    assign cal = applied_cal_q[core];

    assign l1_trip = cfg.l1_en && droop_trips(droop_code_i[core], cfg.level1, cal.offset);
    assign l2_trip = cfg.l2_en && droop_trips(droop_code_i[core], cfg.level2, cal.offset);
    assign trip_any[core]   = l1_trip || l2_trip;
    assign trip_level[core] = l2_trip ? cfg.throttle : '0;

    // Sample pipeline
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        expect_stretch_q[core] <= '0;
        expect_level_q[core]   <= '0;
      end else begin
        expect_stretch_q[core] <= {expect_stretch_q[core][LatencyCycles-2:0], trip_any[core]};
        expect_level_q[core]   <= {expect_level_q[core][LatencyCycles-2:0], trip_level[core]};
      end
    end

    // Register model against the register file. Each register holds for any
    // number of cycles, so induction needs the two to be equal.
    droop_cfg_t design_cfg;

    assign design_cfg = u_dut.core_cfg[core].droop;

    a_model_cfg: assert property (@(posedge clk_i) disable iff (!rst_ni)
        design_cfg.l2_en == droop_cfg_q[core].l2_en
        && design_cfg.l1_en == droop_cfg_q[core].l1_en
        && design_cfg.throttle == droop_cfg_q[core].throttle
        && design_cfg.hyst == droop_cfg_q[core].hyst
        && design_cfg.level2 == droop_cfg_q[core].level2
        && design_cfg.level1 == droop_cfg_q[core].level1);
    a_model_cal: assert property (@(posedge clk_i) disable iff (!rst_ni)
        design_cfg.release_time == droop_cal_q[core].release_time
        && design_cfg.window == droop_cal_q[core].window
        && design_cfg.offset == droop_cal_q[core].offset);

    // Properties
    a_trip_stretch: assert property (@(posedge clk_i) disable iff (!rst_ni)
        !expect_stretch_q[core][LatencyCycles-1] || stretch[core]);
    a_trip_throttle: assert property (@(posedge clk_i) disable iff (!rst_ni)
        throttle[core] >= expect_level_q[core][LatencyCycles-1]);
  end

endmodule
