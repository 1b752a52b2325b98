// ============================================================================
// mvp_dvfs_boot.sv : resynchronization steps and adoption state
// ============================================================================

module mvp_dvfs_boot
  import mvp_dvfs_pkg::*;
#(
    parameter int unsigned NUM_CORES    = 16,
    parameter bit          CORE_RAIL_EN = 1'b1
) (
    input  logic                        clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        rail_ack_i,
    input  logic        [NUM_CORES-1:0] ratio_ack_i,
    input  logic        [NUM_CORES-1:0] core_vack_i,
    input  logic                        rail_idle_i,
    input  logic                        rail_boot_done_i,
    input  logic        [NUM_CORES-1:0] core_idle_i,
    input  logic        [NUM_CORES-1:0] core_boot_done_i,
    input  logic        [NUM_CORES-1:0] vreg_idle_i,
    input  logic        [NUM_CORES-1:0] vreg_boot_done_i,
    input  logic                        adopt_start_i,
    input  logic                        adopt_done_i,
    output boot_state_e                 boot_state_o,
    output logic                        boot_done_o,
    output logic                        rail_boot_restart_o,
    output logic                        vreg_boot_restart_o,
    output logic                        adopting_o,
    output logic                        vf_adopt_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Resynchronization
  // ==========================================================================
  // Rail to the reset VMAX, every core to the boot ratio, then the rail to the
  // boot code, each step as two handshakes of which the first is not trusted.
  // With per-core rails the core codes go to their safe code before the
  // ratios and to the boot code after them.
  boot_state_e boot_state_q;
  boot_state_e boot_state_d;
  logic        boot_done;

  assign boot_done = (boot_state_q == BootRun);

  always_comb begin
    boot_state_d = boot_state_q;
    unique case (boot_state_q)
      BootWaitIdle: begin
        if (!(|ratio_ack_i) && !rail_ack_i && !(CORE_RAIL_EN && (|core_vack_i))) begin
          boot_state_d = BootRailSafe;
        end
      end
      BootRailSafe: begin
        if (rail_idle_i && rail_boot_done_i) begin
          boot_state_d = CORE_RAIL_EN ? BootVregSafe : BootCores;
        end
      end
      BootVregSafe: begin
        if ((&vreg_idle_i) && (&vreg_boot_done_i)) begin
          boot_state_d = BootCores;
        end
      end
      BootCores: begin
        if ((&core_idle_i) && (&core_boot_done_i)) begin
          boot_state_d = CORE_RAIL_EN ? BootVregBoot : BootRail;
        end
      end
      BootVregBoot: begin
        if ((&vreg_idle_i) && (&vreg_boot_done_i)) begin
          boot_state_d = BootRail;
        end
      end
      BootRail: begin
        if (rail_idle_i && rail_boot_done_i) begin
          boot_state_d = BootRun;
        end
      end
      default: boot_state_d = boot_state_q;
    endcase
  end

  // Each handshake count restarts when its safe step ends
  assign rail_boot_restart_o = (boot_state_q == BootRailSafe) && (boot_state_d != BootRailSafe);
  assign vreg_boot_restart_o = (boot_state_q == BootVregSafe) && (boot_state_d != BootVregSafe);

  // ==========================================================================
  // Adoption
  // ==========================================================================
  logic adopting_q;
  logic adopting_d;
  logic vf_adopt_q;

  always_comb begin
    adopting_d = adopting_q;
    if (adopt_start_i) begin
      adopting_d = 1'b1;
    end else if (vf_adopt_q) begin
      adopting_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_state_q <= BootWaitIdle;
      adopting_q   <= 1'b0;
      vf_adopt_q   <= 1'b0;
    end else begin
      if (!boot_done) begin
        boot_state_q <= boot_state_d;
      end
      if (adopt_start_i || vf_adopt_q) begin
        adopting_q <= adopting_d;
      end
      vf_adopt_q <= adopt_done_i;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign boot_state_o = boot_state_q;
  assign boot_done_o  = boot_done;
  assign adopting_o   = adopting_q;
  assign vf_adopt_o   = vf_adopt_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  `MVP_ASSERT(a_adopt_pulse, vf_adopt_o |=> !vf_adopt_o, clk_i, rst_ni)
`endif

  // ==========================================================================
  // Cover points
  // ==========================================================================
`ifndef SYNTHESIS
  // Resynchronization with acknowledges still high from before the reset
  `MVP_COVER(c_resync_ack_in_flight,
             (boot_state_q == BootWaitIdle) && (rail_ack_i || (|ratio_ack_i)), clk_i, rst_ni)
  `MVP_COVER(c_resync_done, boot_done && !$past(boot_done), clk_i, rst_ni)

  // Every step ending
  `MVP_COVER(c_resync_idle, (boot_state_q == BootWaitIdle) && (boot_state_d != BootWaitIdle),
             clk_i, rst_ni)
  `MVP_COVER(c_resync_rail_safe, rail_boot_restart_o, clk_i, rst_ni)
  `MVP_COVER(c_resync_cores, (boot_state_q == BootCores) && (boot_state_d != BootCores), clk_i,
             rst_ni)
  `MVP_COVER(c_resync_rail_boot, (boot_state_q == BootRail) && (boot_state_d != BootRail), clk_i,
             rst_ni)

  if (CORE_RAIL_EN) begin : g_vreg_cover
    `MVP_COVER(c_resync_vreg_safe, vreg_boot_restart_o, clk_i, rst_ni)
    `MVP_COVER(c_resync_vreg_boot, (boot_state_q == BootVregBoot) && (boot_state_d != BootVregBoot),
               clk_i, rst_ni)
  end
`endif

endmodule
