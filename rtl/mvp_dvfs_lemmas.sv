// ============================================================================
// mvp_dvfs_lemmas.sv : proof invariants of the DVFS sequencer
// ============================================================================

// Named signals with no outputs, so synthesis removes the instance. They are
// outside any SYNTHESIS guard, because Yosys reads the RTL with SYNTHESIS
// defined and the proof wrappers assert them by name. Needs are nine bits,
// so they never wrap.
module mvp_dvfs_lemmas
  import mvp_pkg::*;
  import mvp_dvfs_pkg::*;
#(
    parameter int unsigned NUM_CORES    = 16,
    parameter bit          CORE_RAIL_EN = 1'b1
) (
    input logic                           clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // VMAX and RATIO_MIN are applied elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input vf_group_t                      vf_active_i,
    input vf_group_t                      vf_shadow_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input boot_state_e                    boot_state_i,
    input logic                           boot_done_i,
    input logic                           adopting_i,
    input logic                           vf_adopt_i,
    input logic        [TargetStages-1:0] stage_valid_i,
    input ratio_t                         cap_i,
    input logic                           cap_valid_i,
    input ratio_t                         top_i,
    input vcode_t                         rail_target_i,
    input ratio_t      [   NUM_CORES-1:0] core_ack_i,
    input ratio_t      [   NUM_CORES-1:0] ratio_i,
    input logic        [   NUM_CORES-1:0] ratio_req_i,
    input logic        [   NUM_CORES-1:0] timed_out_i,
    input logic        [   NUM_CORES-1:0] core_boot_done_i,
    input boot_count_t [   NUM_CORES-1:0] core_boot_i,
    input vcode_t                         rail_ack_i,
    input vcode_t                         rail_code_i,
    input logic                           rail_req_i,
    input boot_count_t                    rail_boot_i,
    input logic                           rail_lower_pending_i,
    input logic                           rail_boot_step_i,
    input core_vreg_t  [   NUM_CORES-1:0] vreg_status_i,
    input logic        [   NUM_CORES-1:0] vreg_boot_done_i,
    input vcode_t                         vreg_rail_target_i
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Local types and constants
  // ==========================================================================
  typedef logic [VcodeW:0] code_need_t;

  function automatic code_need_t code_need(input vf_table_t codes, input vcode_t guard,
                                           input ratio_t ratio);
    return {1'b0, codes[ratio]} + {1'b0, guard};
  endfunction

  // Order of the boot steps, and 7 for a code that is never reached
  typedef logic [2:0] boot_rank_t;

  // verilog_format: off
  localparam boot_rank_t RankVregSafe = 3'd2;
  localparam boot_rank_t RankCores    = 3'd3;
  localparam boot_rank_t RankVregBoot = 3'd4;
  localparam boot_rank_t RankRun      = 3'd6;
  // verilog_format: on

  function automatic boot_rank_t rank_of(input boot_state_e state);
    unique case (state)
      BootWaitIdle: return 3'd0;
      BootRailSafe: return 3'd1;
      BootVregSafe: return RankVregSafe;
      BootCores:    return RankCores;
      BootVregBoot: return RankVregBoot;
      BootRail:     return 3'd5;
      BootRun:      return RankRun;
      default:      return 3'd7;
    endcase
  endfunction

  // Rail boot code, raised by HEADROOM with per-core rails
  localparam vcode_t RailBootVcode = boot_rail_vcode(CORE_RAIL_EN);

  // ==========================================================================
  // Sequencer state
  // ==========================================================================
  // verilog_format: off
  boot_state_e                 boot_state_q;
  logic                        boot_done;
  logic                        adopting_q;
  logic                        vf_adopt_q;
  logic [TargetStages-1:0]     stage_valid_q;
  ratio_t                      cap;
  logic                        cap_valid;
  ratio_t                      top_q;
  vcode_t                      rail_target_q;
  ratio_t      [NUM_CORES-1:0] core_ack_q;
  ratio_t      [NUM_CORES-1:0] ratio_q;
  logic        [NUM_CORES-1:0] ratio_req_q;
  logic        [NUM_CORES-1:0] timed_out_q;
  logic        [NUM_CORES-1:0] core_boot_done;
  boot_count_t [NUM_CORES-1:0] core_boot_q;
  vcode_t                      rail_ack_q;
  vcode_t                      rail_code_q;
  logic                        rail_req_q;
  boot_count_t                 rail_boot_q;
  logic                        rail_lower_pending;
  logic                        rail_boot_step;

  assign boot_state_q       = boot_state_i;
  assign boot_done          = boot_done_i;
  assign adopting_q         = adopting_i;
  assign vf_adopt_q         = vf_adopt_i;
  assign stage_valid_q      = stage_valid_i;
  assign cap                = cap_i;
  assign cap_valid          = cap_valid_i;
  assign top_q              = top_i;
  assign rail_target_q      = rail_target_i;
  assign core_ack_q         = core_ack_i;
  assign ratio_q            = ratio_i;
  assign ratio_req_q        = ratio_req_i;
  assign timed_out_q        = timed_out_i;
  assign core_boot_done     = core_boot_done_i;
  assign core_boot_q        = core_boot_i;
  assign rail_ack_q         = rail_ack_i;
  assign rail_code_q        = rail_code_i;
  assign rail_req_q         = rail_req_i;
  assign rail_boot_q        = rail_boot_i;
  assign rail_lower_pending = rail_lower_pending_i;
  assign rail_boot_step     = rail_boot_step_i;
  // verilog_format: on

  // ==========================================================================
  // Proof invariants
  // ==========================================================================
  code_need_t [NUM_CORES-1:0] ack_need;
  code_need_t [NUM_CORES-1:0] ack_need_shadow;
  code_need_t [NUM_CORES-1:0] request_need;
  logic       [NUM_CORES-1:0] core_consistent;
  logic       [NUM_CORES-1:0] core_boot_state;
  logic       [NUM_CORES-1:0] ack_legal;
  logic       [NUM_CORES-1:0] rise_covered;
  logic       [NUM_CORES-1:0] lower_covered;
  logic       [NUM_CORES-1:0] adopt_lowers_only;
  logic       [NUM_CORES-1:0] adopt_top_covers;
  logic       [NUM_CORES-1:0] adopt_new_legal;
  code_need_t                 rail_ack_wide;
  code_need_t                 rail_code_wide;
  code_need_t                 rail_target_wide;
  code_need_t                 zero_need;
  code_need_t                 capped_top_need;
  code_need_t                 capped_top_need_shadow;
  ratio_t                     capped_top;
  logic                       rail_consistent;
  logic                       boot_consistent;
  logic                       adopt_consistent;
  logic                       adopt_target_covers;
  logic                       target_floor;

  boot_rank_t                 boot_rank;

  assign boot_rank        = rank_of(boot_state_q);
  assign rail_ack_wide    = {1'b0, rail_ack_q};
  assign rail_code_wide   = {1'b0, rail_code_q};
  assign rail_target_wide = {1'b0, rail_target_q};

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_proof
    assign ack_need[core] = code_need(vf_active_i.codes, vf_active_i.guard, core_ack_q[core]);
    assign ack_need_shadow[core] = code_need(
        vf_shadow_i.codes, vf_shadow_i.guard, core_ack_q[core]
    );
    assign request_need[core] = code_need(vf_active_i.codes, vf_active_i.guard, ratio_q[core]);

    // An idle handshake holds its last request, which was acknowledged
    assign core_consistent[core] = ratio_req_q[core] || (ratio_q[core] == core_ack_q[core]);

    // Boot handshake count and boot ratio
    assign core_boot_state[core] = (core_boot_q[core] <= BootCountDone)
        && ((boot_state_q != BootCores) || !ratio_req_q[core] || !core_boot_done[core])
        && ((boot_rank > RankCores) || !ratio_req_q[core] || (ratio_q[core] == BootRatio))
        && (boot_done || (core_ack_q[core] == BootRatio && ratio_q[core] == BootRatio))
        && ((boot_rank >= RankCores) || (!ratio_req_q[core] && core_boot_q[core] == '0))
        && ((boot_rank <= RankCores) || (core_boot_done[core]
            && (boot_done || !ratio_req_q[core])));

    // Acknowledged ratio legal at the acknowledged rail code
    assign ack_legal[core] = ack_need[core] <= rail_ack_wide;

    // A rise is requested only at a ratio that the acknowledged rail covers
    assign rise_covered[core] = !ratio_req_q[core] || (ratio_q[core] <= core_ack_q[core])
        || (request_need[core] <= rail_ack_wide);

    // A rail decrease is requested only at a code that covers every ratio
    // the core can run at
    assign lower_covered[core] = !rail_lower_pending
        || ((request_need[core] <= rail_code_wide) && (ack_need[core] <= rail_code_wide));

    // While adopting, cores are only lowered, and once the cap is found the
    // highest ratio covers every core
    assign adopt_lowers_only[core] = !adopting_q || !ratio_req_q[core]
        || (ratio_q[core] <= core_ack_q[core]) || (CORE_RAIL_EN && timed_out_q[core]);
    assign adopt_top_covers[core] = CORE_RAIL_EN || !(adopting_q && cap_valid)
        || (top_q >= core_ack_q[core]);

    // At the adoption every acknowledged ratio is legal under the new group
    // With per-core rails a timed-out clock request may still be up
    assign adopt_new_legal[core] = !vf_adopt_q
        || ((CORE_RAIL_EN || !ratio_req_q[core]) && (ack_need_shadow[core] <= rail_ack_wide));
  end

  assign rail_consistent = (rail_req_q || (rail_code_q == rail_ack_q))
      && (rail_boot_q <= BootCountDone)
      && ((stage_valid_q & (stage_valid_q + TargetStages'(1))) == '0);

  // Boot steps: the rail at the reset VMAX, the cores, then the boot code
  assign boot_consistent = (CORE_RAIL_EN ? (boot_rank <= RankRun) : (boot_state_q <= BootRun))
      && ((boot_state_q != BootWaitIdle) || (!rail_req_q && rail_boot_q == '0
          && rail_ack_q == RailBootVcode))
      && ((boot_state_q != BootRailSafe) || ((!rail_req_q || rail_code_q == VmaxReset)
          && (rail_boot_q == '0 ? rail_ack_q == RailBootVcode : rail_ack_q == VmaxReset)))
      && ((boot_rank < RankVregSafe) || (boot_rank > RankVregBoot) || (!rail_req_q
          && rail_boot_q == '0 && rail_ack_q == VmaxReset))
      && ((boot_state_q != BootRail) || ((!rail_req_q || rail_code_q == RailBootVcode)
          && (rail_boot_q == '0 ? rail_ack_q == VmaxReset : rail_ack_q == RailBootVcode)))
      && ((boot_state_q != BootRun) || (rail_boot_q == BootCountDone))
      && (!rail_boot_step || !rail_req_q || (rail_boot_q != BootCountDone))
      && (boot_done || (!adopting_q && !vf_adopt_q));

  // Adoption runs on idle handshakes and raises the rail only, and the cap
  // is still valid when the group changes
  assign adopt_consistent = (!vf_adopt_q || (adopting_q && cap_valid && !rail_req_q))
      && (!adopting_q || !rail_req_q || (rail_code_q > rail_ack_q))
      && (!adopting_q || boot_done);

  // From the cycle after the cap is found, the rail target covers the capped
  // highest ratio under both groups
  assign capped_top = (top_q > cap) ? cap : top_q;
  assign capped_top_need = code_need(vf_active_i.codes, vf_active_i.guard, capped_top);
  assign capped_top_need_shadow = code_need(vf_shadow_i.codes, vf_shadow_i.guard, capped_top);
  assign adopt_target_covers = CORE_RAIL_EN || !(adopting_q && cap_valid && stage_valid_q[0])
      || ((capped_top_need <= rail_target_wide) && (capped_top_need_shadow <= rail_target_wide));

  // The rail target is never below the need of ratio 0
  assign zero_need = code_need(vf_active_i.codes, vf_active_i.guard, '0);
  assign target_floor = zero_need <= rail_target_wide;

  `MVP_ASSERT(a_core_consistent, &core_consistent, clk_i, rst_ni)
  `MVP_ASSERT(a_core_boot_state, &core_boot_state, clk_i, rst_ni)
  `MVP_ASSERT(a_ack_legal, &ack_legal, clk_i, rst_ni)
  `MVP_ASSERT(a_rise_covered, &rise_covered, clk_i, rst_ni)
  `MVP_ASSERT(a_lower_covered, &lower_covered, clk_i, rst_ni)
  `MVP_ASSERT(a_adopt_lowers_only, &adopt_lowers_only, clk_i, rst_ni)
  `MVP_ASSERT(a_adopt_top_covers, &adopt_top_covers, clk_i, rst_ni)
  `MVP_ASSERT(a_adopt_target_covers, adopt_target_covers, clk_i, rst_ni)
  `MVP_ASSERT(a_adopt_new_legal, &adopt_new_legal, clk_i, rst_ni)
  `MVP_ASSERT(a_rail_consistent, rail_consistent, clk_i, rst_ni)
  `MVP_ASSERT(a_boot_consistent, boot_consistent, clk_i, rst_ni)
  `MVP_ASSERT(a_adopt_consistent, adopt_consistent, clk_i, rst_ni)
  `MVP_ASSERT(a_target_floor, target_floor, clk_i, rst_ni)

  // ==========================================================================
  // Proof invariants, per-core rails
  // ==========================================================================
  // With per-core rails a core's frequency is judged against its own core
  // code, and the core code plus HEADROOM against the rail
  if (CORE_RAIL_EN) begin : g_rail_proof
    logic       [NUM_CORES-1:0] vreg_consistent;
    logic       [NUM_CORES-1:0] vreg_boot_state;
    logic       [NUM_CORES-1:0] frequency_safe;
    logic       [NUM_CORES-1:0] headroom_safe;
    logic       [NUM_CORES-1:0] switch_legal;
    logic                       rail_bounded;
    ratio_t     [NUM_CORES-1:0] frequency;
    vcode_t     [NUM_CORES-1:0] code_low;
    vcode_t     [NUM_CORES-1:0] code_high;
    code_need_t [NUM_CORES-1:0] code_need_active;
    code_need_t [NUM_CORES-1:0] code_need_shadow;
    vcode_t                     rail_low;
    code_need_t                 rail_low_wide;

    assign rail_low = rail_lower_pending ? rail_code_q : rail_ack_q;
    assign rail_low_wide = {1'b0, rail_low};

    // The rail stays at or below the reset VMAX, so every core code does
    // too, and a code target saturated at 255 never passes a compare
    assign rail_bounded = (rail_ack_q <= VmaxReset) && (rail_code_q <= VmaxReset)
        && (vreg_rail_target_i <= VmaxReset);

    for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
      vcode_t ack;
      vcode_t request;
      logic   pending;
      logic   boot_count_done;

      assign ack = vreg_status_i[core].ack;
      assign request = vreg_status_i[core].req;
      assign pending = vreg_status_i[core].pending;
      assign boot_count_done = vreg_boot_done_i[core];

      assign frequency[core] = (ratio_req_q[core] && (ratio_q[core] > core_ack_q[core])) ?
          ratio_q[core] : core_ack_q[core];
      assign code_low[core] = (pending && (request < ack)) ? request : ack;
      assign code_high[core] = (pending && (request > ack)) ? request : ack;
      assign code_need_active[core] = code_need(
          vf_active_i.codes, vf_active_i.guard, frequency[core]
      );
      assign code_need_shadow[core] = code_need(
          vf_shadow_i.codes, vf_shadow_i.guard, frequency[core]
      );

      // An idle core regulator handshake holds its acknowledged code
      assign vreg_consistent[core] = pending || (request == ack);

      // Codes of each boot step. The handshake count restarts when the safe
      // step ends.
      assign vreg_boot_state[core] =
          ((boot_rank >= RankVregSafe) || (!pending && !boot_count_done && ack == BootVcode
              && request == BootVcode))
          && ((boot_state_q != BootVregSafe) || ((!pending || request == ResyncCoreVcode)
              && (ack == BootVcode || ack == ResyncCoreVcode)
              && (!boot_count_done || (!pending && ack == ResyncCoreVcode))))
          && ((boot_state_q != BootCores) || (!pending && !boot_count_done
              && ack == ResyncCoreVcode))
          && ((boot_state_q != BootVregBoot) || ((!pending || request == BootVcode)
              && (ack == ResyncCoreVcode || ack == BootVcode)
              && (!boot_count_done || (!pending && ack == BootVcode))))
          && ((boot_rank <= RankVregBoot) || (boot_count_done
              && (boot_done || (!pending && ack == BootVcode))));

      // Both invariant parts on the sequencer's own state
      assign frequency_safe[core] = !boot_done || (code_need_active[core] <= {1'b0, code_low[core]});
      assign headroom_safe[core] = !boot_done
          || ({1'b0, code_high[core]} + {1'b0, vf_active_i.headroom} <= rail_low_wide);

      // At the switch every core is legal under the new group too
      assign switch_legal[core] = !vf_adopt_q
          || ((code_need_shadow[core] <= {1'b0, code_low[core]})
              && ({1'b0, code_high[core]} + {1'b0, vf_shadow_i.headroom} <= rail_low_wide));
    end

    `MVP_ASSERT(a_vreg_consistent, &vreg_consistent, clk_i, rst_ni)
    `MVP_ASSERT(a_vreg_boot_state, &vreg_boot_state, clk_i, rst_ni)
    `MVP_ASSERT(a_frequency_safe, &frequency_safe, clk_i, rst_ni)
    `MVP_ASSERT(a_headroom_safe, &headroom_safe, clk_i, rst_ni)
    `MVP_ASSERT(a_switch_legal, &switch_legal, clk_i, rst_ni)
    `MVP_ASSERT(a_rail_bounded, rail_bounded, clk_i, rst_ni)
  end else begin : g_shared_proof
    // The core regulators are idle without per-core rails. The block is
    // named apart from g_rail_proof, because Verilator resolves no
    // hierarchical name through a generate block that has a twin.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_vreg;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_vreg = (|vreg_status_i) ^ (|vreg_boot_done_i) ^ (|vreg_rail_target_i);
  end

endmodule
