// ============================================================================
// mvp_pcu_cover.sv : cover points at the top-level ports
// ============================================================================

module mvp_pcu_cover
  import mvp_pkg::*;
#(
    parameter int unsigned NUM_CORES    = 16,
    parameter bit          CORE_RAIL_EN = 1'b1
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   apb_psel_i,
    input logic                   apb_penable_i,
    input logic                   apb_pwrite_i,
    input addr_t                  apb_paddr_i,
    input logic   [NUM_CORES-1:0] snap_req_o,
    input logic   [NUM_CORES-1:0] snap_valid_i,
    input logic   [NUM_CORES-1:0] snap_ready_o,
    input logic   [NUM_CORES-1:0] stretch_o,
    input ratio_t [NUM_CORES-1:0] ratio_o,
    input logic   [NUM_CORES-1:0] ratio_req_o,
    input logic   [NUM_CORES-1:0] ratio_ack_i,
    input logic                   rail_req_o,
    input logic                   rail_ack_i,
    input vcode_t [NUM_CORES-1:0] core_vcode_o,
    input logic   [NUM_CORES-1:0] core_vreq_o,
    input logic   [NUM_CORES-1:0] core_vack_i
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Port history
  // ==========================================================================
  // The acknowledged ratio of each core, whether the core has presented a
  // beat since its last snapshot request, and the stretch of the last cycle
  ratio_t [NUM_CORES-1:0] ratio_ack_q;
  logic   [NUM_CORES-1:0] answered_q;
  logic   [NUM_CORES-1:0] requested_q;
  logic   [NUM_CORES-1:0] stretch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_ack_q <= {NUM_CORES{BootRatio}};
      answered_q  <= '0;
      requested_q <= '0;
      stretch_q   <= '0;
    end else begin
      stretch_q <= stretch_o;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (ratio_req_o[core] && ratio_ack_i[core]) begin
          ratio_ack_q[core] <= ratio_o[core];
        end
        if (snap_req_o[core]) begin
          answered_q[core]  <= 1'b0;
          requested_q[core] <= 1'b1;
        end else if (snap_valid_i[core]) begin
          answered_q[core] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  logic [NUM_CORES-1:0] trip_start;
  logic [NUM_CORES-1:0] ratio_rising;
  logic [NUM_CORES-1:0] ratio_falling;
  logic [NUM_CORES-1:0] silent;
  logic                 rail_busy;
  logic                 droop_write;

  assign trip_start = stretch_o & ~stretch_q;
  assign rail_busy = rail_req_o || rail_ack_i;
  assign silent = snap_req_o & requested_q & ~answered_q & ~snap_valid_i;

  // Per-core DROOP_CFG and DROOP_CAL
  assign droop_write   = apb_psel_i && apb_penable_i && apb_pwrite_i && apb_paddr_i[11] &&
      ((apb_paddr_i[6:0] == CoreDroopCfg[6:0]) || (apb_paddr_i[6:0] == CoreDroopCal[6:0]));

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      ratio_rising[core]  = ratio_req_o[core] && (ratio_o[core] > ratio_ack_q[core]);
      ratio_falling[core] = ratio_req_o[core] && (ratio_o[core] < ratio_ack_q[core]);
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // Droop trips during other traffic
  `MVP_COVER(c_trip_in_ratio_rise, |(trip_start & ratio_rising), clk_i, rst_ni)
  `MVP_COVER(c_trip_in_ratio_fall, |(trip_start & ratio_falling), clk_i, rst_ni)
  `MVP_COVER(c_trip_in_rail_change, |trip_start && rail_busy, clk_i, rst_ni)
  `MVP_COVER(c_trip_in_droop_write, |trip_start && droop_write, clk_i, rst_ni)

  // A core that has not answered its last request when the next one comes
  `MVP_COVER(c_silent_core, |silent, clk_i, rst_ni)

  // Reset and the first cycle after it. These are sampled through reset, so
  // they pass a constant in place of the disable.
  `MVP_COVER(c_reset_in_droop, !rst_ni && $past(rst_ni) && $past(|stretch_o), clk_i, 1'b1)
  `MVP_COVER(c_reset_in_transition, !rst_ni && $past(rst_ni) && $past
             (rail_req_o || (|ratio_req_o)), clk_i, 1'b1)
  `MVP_COVER(c_reset_in_drain, !rst_ni && $past(rst_ni) && $past(|(snap_valid_i & snap_ready_o)),
             clk_i, 1'b1)
  `MVP_COVER(c_reset_in_access, !rst_ni && $past(rst_ni) && $past(apb_psel_i), clk_i, 1'b1)
  `MVP_COVER(c_access_after_reset, rst_ni && !$past(rst_ni) && apb_psel_i, clk_i, 1'b1)
  `MVP_COVER(c_beat_after_reset, rst_ni && !$past(rst_ni) && (|snap_valid_i), clk_i, 1'b1)

  // ==========================================================================
  // Core regulators
  // ==========================================================================
  if (CORE_RAIL_EN) begin : g_core_rail
    vcode_t [NUM_CORES-1:0] core_ack_q;
    logic   [NUM_CORES-1:0] core_rising;
    logic   [NUM_CORES-1:0] core_falling;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        core_ack_q <= {NUM_CORES{BootVcode}};
      end else begin
        for (int core = 0; core < NUM_CORES; core++) begin
          if (core_vreq_o[core] && core_vack_i[core]) begin
            core_ack_q[core] <= core_vcode_o[core];
          end
        end
      end
    end

    always_comb begin
      for (int core = 0; core < NUM_CORES; core++) begin
        core_rising[core]  = core_vreq_o[core] && (core_vcode_o[core] > core_ack_q[core]);
        core_falling[core] = core_vreq_o[core] && (core_vcode_o[core] < core_ack_q[core]);
      end
    end

    `MVP_COVER(c_trip_in_core_rise, |(trip_start & core_rising), clk_i, rst_ni)
    `MVP_COVER(c_trip_in_core_fall, |(trip_start & core_falling), clk_i, rst_ni)
    `MVP_COVER(c_core_and_ratio_busy, |(core_vreq_o & ratio_req_o), clk_i, rst_ni)
    `MVP_COVER(c_reset_in_core_handshake, !rst_ni && $past(rst_ni) && $past(
               |(core_vreq_o | core_vack_i)), clk_i, 1'b1)
    `MVP_COVER(c_core_ack_after_reset, rst_ni && !$past(rst_ni) && (|core_vack_i), clk_i, 1'b1)
  end

endmodule

bind mvp_pcu mvp_pcu_cover #(
    .NUM_CORES   (NUM_CORES),
    .CORE_RAIL_EN(CORE_RAIL_EN)
) u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .apb_psel_i   (apb_psel_i),
    .apb_penable_i(apb_penable_i),
    .apb_pwrite_i (apb_pwrite_i),
    .apb_paddr_i  (apb_paddr_i),
    .snap_req_o   (snap_req_o),
    .snap_valid_i (snap_valid_i),
    .snap_ready_o (snap_ready_o),
    .stretch_o    (stretch_o),
    .ratio_o      (ratio_o),
    .ratio_req_o  (ratio_req_o),
    .ratio_ack_i  (ratio_ack_i),
    .rail_req_o   (rail_req_o),
    .rail_ack_i   (rail_ack_i),
    .core_vcode_o (core_vcode_o),
    .core_vreq_o  (core_vreq_o),
    .core_vack_i  (core_vack_i)
);
