// ============================================================================
// mvp_alloc_pkg.sv : budget allocator internal types
// ============================================================================

package mvp_alloc_pkg;

  import mvp_pkg::*;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned TargetW     = PowerW + 1;
  localparam int unsigned PoolW       = PowerW + 1;
  localparam int unsigned CostSumW    = PowerW + CoreIdxW + 1;
  localparam int unsigned WeightSumW  = 12;
  localparam int unsigned LeakSumW    = PowerW + CoreIdxW;
  localparam int unsigned TableCountW = RatioW + 1;
  localparam int unsigned NeedW       = VcodeW + 1;
  localparam int unsigned SlotW       = 6;
  localparam int unsigned BitW        = 3;
  localparam int unsigned RailNeedW   = VcodeW + 2;
  localparam int unsigned HtabW       = 16;
  localparam int unsigned HtabFracW   = 12;
  localparam int unsigned BudgetCurW  = CostSumW;
  localparam int unsigned WattsW      = VcodeW + CostSumW;
  localparam int unsigned Budget200W  = PowerW + 8;
  // verilog_format: on

  // verilog_format: off
  typedef logic [TargetW-1:0]     target_t;
  typedef logic [PoolW-1:0]       pool_t;
  typedef logic [CostSumW-1:0]    cost_sum_t;
  typedef logic [WeightSumW-1:0]  weight_sum_t;
  typedef logic [LeakSumW-1:0]    leak_sum_t;
  typedef logic [TableCountW-1:0] table_count_t;
  typedef logic [NeedW-1:0]       need_t;
  typedef logic [SlotW-1:0]       slot_t;
  typedef logic [BitW-1:0]        bit_t;
  typedef logic [RailNeedW-1:0]   rail_need_t;
  typedef logic [HtabW-1:0]       htab_t;
  typedef logic [BudgetCurW-1:0]  budget_cur_t;
  typedef logic [WattsW-1:0]      watts_t;
  typedef logic [Budget200W-1:0]  budget200_t;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Schedule
  // --------------------------------------------------------------------------
  // A fit result is written four cycles after its issue decision, in time
  // for the next round when a round takes at least five slots. The current
  // pipeline of per-core rails is four stages longer.
  localparam int unsigned FitTurn = 5;
  localparam int unsigned FitTurnRail = 9;

  function automatic int unsigned fit_turn(input bit core_rail_en);
    return core_rail_en ? FitTurnRail : FitTurn;
  endfunction

  // Cycle of MF with per-core rails, counted from the start cycle. A run
  // that builds the table has MF by start + N + 165 when the evaluator is
  // free, and each leakage request delays it by one cycle at most. The run
  // overlaps two intervals at most, of 3N leakage requests each.
  function automatic int unsigned mf_cycle_rail(input int unsigned num_cores);
    return 7 * num_cores + 166;
  endfunction

  // Cycles the registered watts compare needs after its operands settle
  localparam int unsigned WattsSettle = 2;

  // Prep slot of core 0, after the table count at VMAX has settled
  localparam int unsigned PrepFirstCore = 4;

  typedef enum logic [1:0] {
    CtxMin   = 2'd0,
    CtxFloor = 2'd1,
    CtxTrial = 2'd2,
    CtxFinal = 2'd3
  } alloc_context_e;

  typedef enum logic [3:0] {
    PhaseIdle    = 4'd0,
    PhasePrep    = 4'd1,
    PhaseSetup   = 4'd2,
    PhaseBase    = 4'd3,
    PhaseBudget  = 4'd4,
    PhaseSearch  = 4'd5,
    PhaseShare1  = 4'd6,
    PhaseCap     = 4'd7,
    PhaseRecip   = 4'd8,
    PhaseShare2  = 4'd9,
    PhaseFit     = 4'd10,
    PhaseSum     = 4'd11,
    PhaseStep    = 4'd12,
    PhaseStepFit = 4'd13,
    PhasePublish = 4'd14,
    PhaseDivide  = 4'd15
  } alloc_phase_e;

  // One-hot phase, indexed by alloc_phase_e
  localparam int unsigned NumPhases = 16;

  typedef logic [NumPhases-1:0] phase_set_t;

  // Slot compares of the present cycle, decoded a cycle early
  typedef struct packed {
    logic zero;
    logic post;
    logic count;
    logic prep_end;
    logic prep_core;
    logic core;
    logic pair;
    logic round_end;
    logic round_past;
    logic turn_end;
    logic turn_past;
  } slot_flags_t;

endpackage
