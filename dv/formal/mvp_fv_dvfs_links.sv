// ============================================================================
// mvp_fv_dvfs_links.sv : sequencer invariants and plant links for induction
// ============================================================================

module mvp_fv_dvfs_links
  import mvp_pkg::*;
  import mvp_fv_pkg::*;
#(
    parameter int unsigned NUM_CORES    = 2,
    parameter int unsigned LEMMA_RATIOS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Invariant signals of the sequencer and its table search
    input logic                 search_sound_i,
    input logic                 results_sound_i,
    input logic                 key_held_i,
    input logic                 stages_current_i,
    input logic [NUM_CORES-1:0] core_consistent_i,
    input logic [NUM_CORES-1:0] core_boot_state_i,
    input logic [NUM_CORES-1:0] ack_legal_i,
    input logic [NUM_CORES-1:0] rise_covered_i,
    input logic [NUM_CORES-1:0] lower_covered_i,
    input logic [NUM_CORES-1:0] adopt_lowers_only_i,
    input logic [NUM_CORES-1:0] adopt_top_covers_i,
    input logic                 adopt_target_covers_i,
    input logic [NUM_CORES-1:0] adopt_new_legal_i,
    input logic                 rail_consistent_i,
    input logic                 boot_consistent_i,
    input logic                 adopt_consistent_i,
    input logic                 target_floor_i,

    // Sequencer state
    input logic                   [          2:0] boot_state_i,
    input logic                   [          1:0] rail_boot_i,
    input logic   [NUM_CORES-1:0] [          1:0] core_boot_i,
    input logic                                   boot_done_i,
    input logic                                   adopting_i,
    input logic                                   rail_req_i,
    input vcode_t                                 rail_ack_code_i,
    input logic                   [NUM_CORES-1:0] ratio_req_i,
    input ratio_t                 [NUM_CORES-1:0] core_ack_code_i,

    // V/F groups as the sequencer sees them
    input vf_group_t vf_active_i,
    input vf_group_t vf_shadow_i,
    input logic      vf_pending_i,

    // Ratios the sequencer holds, at which the rising-table lemma is applied
    input ratio_t [LEMMA_RATIOS-1:0] lemma_ratios_i,

    // Plants and the rail acknowledges counted after reset
    input logic   [          2:0] rail_acks_i,
    input logic                   plant_rail_ack_i,
    input logic                   plant_rail_stale_i,
    input vcode_t                 plant_rail_level_i,
    input logic   [NUM_CORES-1:0] plant_ratio_ack_i,
    input logic   [NUM_CORES-1:0] plant_ratio_stale_i,
    input ratio_t [NUM_CORES-1:0] plant_ratio_level_i
);

  localparam int unsigned BootRailAcks = 4;

  // Boot state codes of the sequencer
  // verilog_format: off
  localparam logic [2:0] StateWaitIdle = 3'd0;
  localparam logic [2:0] StateRailSafe = 3'd1;
  localparam logic [2:0] StateCores    = 3'd2;
  localparam logic [2:0] StateRail     = 3'd3;
  localparam logic [1:0] BootAcksDone  = 2'd2;
  // verilog_format: on

  // ==========================================================================
  // Sequencer invariants
  // ==========================================================================
  a_search_sound: assert property (@(posedge clk_i) disable iff (!rst_ni) search_sound_i);
  a_results_sound: assert property (@(posedge clk_i) disable iff (!rst_ni) results_sound_i);
  a_key_held: assert property (@(posedge clk_i) disable iff (!rst_ni) key_held_i);
  a_stages_current: assert property (@(posedge clk_i) disable iff (!rst_ni) stages_current_i);
  a_core_consistent: assert property (@(posedge clk_i) disable iff (!rst_ni)
      &core_consistent_i);
  a_core_boot_state: assert property (@(posedge clk_i) disable iff (!rst_ni)
      &core_boot_state_i);
  a_ack_legal: assert property (@(posedge clk_i) disable iff (!rst_ni) &ack_legal_i);
  a_rise_covered: assert property (@(posedge clk_i) disable iff (!rst_ni) &rise_covered_i);
  a_lower_covered: assert property (@(posedge clk_i) disable iff (!rst_ni) &lower_covered_i);
  a_adopt_lowers_only: assert property (@(posedge clk_i) disable iff (!rst_ni)
      &adopt_lowers_only_i);
  a_adopt_top_covers: assert property (@(posedge clk_i) disable iff (!rst_ni)
      &adopt_top_covers_i);
  a_adopt_target_covers: assert property (@(posedge clk_i) disable iff (!rst_ni)
      adopt_target_covers_i);
  a_adopt_new_legal: assert property (@(posedge clk_i) disable iff (!rst_ni)
      &adopt_new_legal_i);
  a_rail_consistent: assert property (@(posedge clk_i) disable iff (!rst_ni) rail_consistent_i);
  a_boot_consistent: assert property (@(posedge clk_i) disable iff (!rst_ni) boot_consistent_i);
  a_adopt_consistent: assert property (@(posedge clk_i) disable iff (!rst_ni)
      adopt_consistent_i);
  a_target_floor: assert property (@(posedge clk_i) disable iff (!rst_ni) target_floor_i);

  // ==========================================================================
  // V/F groups
  // ==========================================================================
  // Only groups that pass the commit check are held, and the reset group
  // until the first adoption
  a_active_legal: assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_legal(vf_active_i));
  a_pending_legal: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !vf_pending_i || commit_ok(vf_shadow_i, vf_active_i));
  a_adopting_pending: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !adopting_i || vf_pending_i);
  a_boot_table: assert property (@(posedge clk_i) disable iff (!rst_ni)
      boot_done_i || vf_active_i == vf_reset_group());

  // ==========================================================================
  // Rising-table lemma
  // ==========================================================================
  // A non-decreasing table is non-decreasing between any two ratios. The
  // solvers derive this only through a chain of up to 63 neighbour
  // comparisons, so it is assumed here at the ratios the sequencer holds, and
  // run vf_rising.lemma proves it for every table and every pair.
  logic active_rising;
  logic shadow_rising;

  assign active_rising = vf_rising(vf_active_i.codes);
  assign shadow_rising = vf_rising(vf_shadow_i.codes);

  for (genvar low = 0; low < LEMMA_RATIOS; low++) begin : g_lemma_low
    for (genvar high = 0; high < LEMMA_RATIOS; high++) begin : g_lemma_high
      if (low != high) begin : g_pair
        m_active_rising: assume property (@(posedge clk_i)
            !active_rising
            || rising_pair(vf_active_i.codes, lemma_ratios_i[low], lemma_ratios_i[high]));
        m_shadow_rising: assume property (@(posedge clk_i)
            !shadow_rising
            || rising_pair(vf_shadow_i.codes, lemma_ratios_i[low], lemma_ratios_i[high]));
      end
    end
  end

  // ==========================================================================
  // Plants
  // ==========================================================================
  // An acknowledge is low in the cycle a request rises, every rail
  // acknowledge after reset is one of the boot handshakes until BOOT_DONE,
  // and the plants hold the acknowledged codes once their boot handshakes
  // are done
  logic [2:0] rail_acks_expected;

  always_comb begin
    unique case (boot_state_i)
      StateWaitIdle: rail_acks_expected = 3'd0;
      StateRailSafe: rail_acks_expected = 3'(rail_boot_i);
      StateCores:    rail_acks_expected = 3'(BootAcksDone);
      StateRail:     rail_acks_expected = 3'(BootAcksDone) + 3'(rail_boot_i);
      default:       rail_acks_expected = 3'(BootRailAcks);
    endcase
  end

  a_rail_acks_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
      rail_acks_i == rail_acks_expected);
  a_rail_plant: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!rail_req_i || !plant_rail_ack_i)
      && (rail_acks_i == '0 || !plant_rail_stale_i)
      && (rail_acks_i < 3'(BootAcksDone) || plant_rail_level_i == rail_ack_code_i));

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    a_ratio_plant: assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!ratio_req_i[core] || !plant_ratio_ack_i[core])
        && (core_boot_i[core] == '0 || !plant_ratio_stale_i[core])
        && (core_boot_i[core] != BootAcksDone
            || plant_ratio_level_i[core] == core_ack_code_i[core]));
  end

endmodule
