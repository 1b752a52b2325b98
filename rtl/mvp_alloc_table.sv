// ============================================================================
// mvp_alloc_table.sv : allocator table counts and code lookups
// ============================================================================

module mvp_alloc_table
  import mvp_pkg::*;
  import mvp_alloc_pkg::*;
#(
    parameter bit CORE_RAIL_EN = 1'b0
) (
    input  logic           clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           run_active_i,
    input  vf_group_t      vf_i,
    // Only the phases and slot compares that load or read the table are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  phase_set_t     phase_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  alloc_context_e context_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_flags_t    slot_flags_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  vcode_t         code_i,
    input  ratio_t         floor_max_i,
    input  vcode_t         rail_floor_i,
    input  ratio_t         search_ratio_i,
    output vcode_t         search_code_o,
    output ratio_t         ratio_lo_o,
    output ratio_t         rmax_o,
    output table_count_t   rho_o,
    output ratio_t         rcap_o,
    output vcode_t         code_lo_o,
    output vcode_t         code_floor_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Local types
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = NumRatios / GroupSize;
  localparam int unsigned EntryW    = $clog2(GroupSize);
  localparam int unsigned GroupW    = RatioW - EntryW;
  // verilog_format: on

  // Code less guard band and headroom, with the borrow in the top bit
  typedef logic [NeedW+1:0] room_t;

  // verilog_format: off
  typedef logic [EntryW-1:0] entry_t;
  typedef logic [GroupW-1:0] group_t;
  typedef logic [GroupW:0]   group_count_t;
  // verilog_format: on
  typedef vcode_t [NumGroups-1:0][GroupSize-1:0] group_table_t;

  function automatic logic fits(input vcode_t code, input room_t room);
    return !room[NeedW+1] && (rail_need_t'(code) <= room[NeedW:0]);
  endfunction

  function automatic vcode_t code_of_rail(input rail_need_t need);
    return (need[RailNeedW-1:VcodeW] != '0) ? '1 : need[VcodeW-1:0];
  endfunction

  function automatic vcode_t vcode_max(input vcode_t a, input vcode_t b);
    return (a > b) ? a : b;
  endfunction

  // HEADROOM counts only with per-core rails
  vcode_t headroom;

  assign headroom = CORE_RAIL_EN ? vf_i.headroom : '0;

  // Index of the first entry that does not fit
  function automatic group_count_t first_miss(input logic [GroupSize-1:0] fit);
    group_count_t index;
    index = group_count_t'(GroupSize);
    for (int i = GroupSize - 1; i >= 0; i--) begin
      if (!fit[i]) begin
        index = group_count_t'(i);
      end
    end
    return index;
  endfunction

  logic run_clk;

  mvp_clock_gate u_run_gate (
      .clk_i    (clk_i),
      .en_i     (run_active_i),
      .test_en_i(1'b0),
      .clk_o    (run_clk)
  );

  // ==========================================================================
  // Table counts
  // ==========================================================================
  // cnt(x) is the number of ratios legal at code x. The count of a code
  // loaded in cycle t is valid from cycle t + 3 until two cycles after the
  // next load. The active table is non-decreasing, so cnt(x) is the index of
  // the first ratio whose need exceeds x. The first level finds its group
  // from the last entry of every group, and the second finds the entry
  // within that group through the shared group port.
  logic                         table_load;
  need_t                        table_key;
  room_t                        table_room_q;
  logic                         level1_q;
  logic                         level2_q;
  logic         [NumGroups-1:0] group_fits;
  group_count_t                 group_q;
  logic         [GroupSize-1:0] entry_fits;
  entry_t                       entry;
  table_count_t                 table_count_q;

  // Shared group port
  group_table_t                 groups;
  vcode_t       [GroupSize-1:0] group_codes;
  group_t                       group_select;
  ratio_t                       port_ratio;
  vcode_t                       port_code;
  vcode_t                       port_rail;

  // Minimum ratio and floors
  ratio_t                       lookup_ratio;
  group_t                       lookup_group;
  vcode_t                       lookup_code;
  vcode_t                       lookup_rail;

  // VMAX in the prep phase, then the code under test less one, or the chosen
  // code itself in the final pass
  assign table_load = (phase_i[PhasePrep] || phase_i[PhaseSetup]) && slot_flags_i.zero;

  // With per-core rails the minimum context counts at its own code, which
  // gives the lowest ratio of the search
  always_comb begin
    table_key = need_t'(code_i) - need_t'(1);
    if ((context_i == CtxFinal) || (CORE_RAIL_EN && (context_i == CtxMin))) begin
      table_key = need_t'(code_i);
    end
    if (phase_i[PhasePrep]) begin
      table_key = need_t'(vf_i.vmax);
    end
  end

  assign groups       = vf_i.codes;
  assign group_select = level2_q ? group_t'(group_q) : port_ratio[RatioW-1:EntryW];
  assign group_codes  = groups[group_select];

  // Level 1
  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      group_fits[g] = fits(groups[g][GroupSize-1], table_room_q);
    end
  end

  // Level 2, where the last entry of the group never fits
  always_comb begin
    entry_fits = '0;
    for (int e = 0; e < GroupSize - 1; e++) begin
      entry_fits[e] = fits(group_codes[e], table_room_q);
    end
    entry = (group_q == group_count_t'(NumGroups)) ? '0 : entry_t'(first_miss(entry_fits));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level1_q <= 1'b0;
      level2_q <= 1'b0;
    end else begin
      level1_q <= table_load;
      level2_q <= level1_q;
    end
  end

  always_ff @(posedge run_clk) begin
    if (table_load) begin
      table_room_q <= room_t'(table_key) - room_t'(vf_i.guard) - room_t'(headroom);
    end
    if (level1_q) begin
      group_q <= first_miss(group_fits);
    end
    if (level2_q) begin
      table_count_q <= {group_q, entry};
    end
  end

  // Ratio under test of a search over ratios, or else the prep ratio
  always_comb begin
    port_ratio = lookup_ratio;
    if (CORE_RAIL_EN && phase_i[PhaseSearch]) begin
      port_ratio = search_ratio_i;
    end
  end

  assign port_code = group_codes[port_ratio[EntryW-1:0]];
  assign port_rail = code_of_rail(
      rail_need_t'(port_code) + rail_need_t'(vf_i.guard) + rail_need_t'(headroom)
  );

  // Codes of the minimum ratio and the floors, one ratio per cycle. With
  // per-core rails they read the table apart from the group port, which keeps
  // the late search ratio off the paths into code_lo_q and code_floor_q.
  assign lookup_ratio = slot_flags_i.prep_end ? floor_max_i : vf_i.ratio_min;

  // Level 2 sets this group as it sets the port's. No code loads in those
  // cycles, but the read then equals the port's prep read in every state,
  // which an equivalence check by induction needs.
  assign lookup_group = level2_q ? group_t'(group_q) : lookup_ratio[RatioW-1:EntryW];
  assign lookup_code = CORE_RAIL_EN ? groups[lookup_group][lookup_ratio[EntryW-1:0]] : port_code;
  assign lookup_rail = code_of_rail(
      rail_need_t'(lookup_code) + rail_need_t'(vf_i.guard) + rail_need_t'(headroom)
  );

  // ==========================================================================
  // Counts and codes of the run
  // ==========================================================================
  ratio_t       rmax_q;
  table_count_t rho_q;
  ratio_t       rcap_q;
  ratio_t       ratio_lo_q;
  vcode_t       code_lo_q;
  vcode_t       code_floor_q;
  vcode_t       code_lo;
  vcode_t       code_floor;

  // With per-core rails the run starts no lower than the rail floor
  assign code_lo    = CORE_RAIL_EN ? vcode_max(rail_floor_i, lookup_rail) : lookup_rail;
  assign code_floor = CORE_RAIL_EN ? vcode_max(code_lo_q, lookup_rail) : lookup_rail;

  always_ff @(posedge run_clk) begin
    // Codes of the minimum ratio and the floors
    if (phase_i[PhasePrep] && slot_flags_i.count) begin
      rmax_q    <= ratio_t'(table_count_q - table_count_t'(1));
      code_lo_q <= code_lo;
    end
    if (phase_i[PhasePrep] && slot_flags_i.prep_end) begin
      code_floor_q <= code_floor;
    end

    // Table counts of the code under test
    if (phase_i[PhaseSetup] && slot_flags_i.count) begin
      rho_q  <= table_count_q;
      rcap_q <= ratio_t'(table_count_q - table_count_t'(1));
    end
    if (phase_i[PhaseSetup] && slot_flags_i.count && (context_i == CtxMin)) begin
      ratio_lo_q <= ratio_t'(table_count_q - table_count_t'(1));
    end
  end

  assign search_code_o = port_rail;
  assign ratio_lo_o    = ratio_lo_q;
  assign rmax_o        = rmax_q;
  assign rho_o         = rho_q;
  assign rcap_o        = rcap_q;
  assign code_lo_o     = code_lo_q;
  assign code_floor_o  = code_floor_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Table searches against their definitions
  need_t table_key_q;
  logic  table_count_used;
  logic  lookup_min;
  logic  lookup_floor;

  function automatic rail_need_t need_of(input ratio_t index);
    return rail_need_t'(vf_i.codes[index]) + rail_need_t'(vf_i.guard) + rail_need_t'(headroom);
  endfunction

  function automatic table_count_t count_of(input need_t key);
    table_count_t count;
    count = '0;
    for (int r = 0; r < NumRatios; r++) begin
      count += table_count_t'(need_of(ratio_t'(r)) <= rail_need_t'(key));
    end
    return count;
  endfunction

  always_ff @(posedge clk_i) begin
    if (table_load) begin
      table_key_q <= table_key;
    end
  end

  assign table_count_used = (phase_i[PhasePrep] || phase_i[PhaseSetup]) && slot_flags_i.count;
  assign lookup_min       = phase_i[PhasePrep] && slot_flags_i.count;
  assign lookup_floor     = phase_i[PhasePrep] && slot_flags_i.prep_end;

  // The search relies on a non-decreasing table
  `MVP_ASSERT(a_table_rising, !phase_i[PhaseIdle] |-> vf_rising(vf_i.codes), clk_i, rst_ni)
  `MVP_ASSERT(a_table_count_exact, table_count_used |-> table_count_q == count_of(table_key_q),
              clk_i, rst_ni)
  `MVP_ASSERT(a_lookup_min_exact, lookup_min |-> lookup_rail == code_of_rail(
                                  need_of(vf_i.ratio_min)), clk_i, rst_ni)
  `MVP_ASSERT(a_lookup_floor_exact,
              lookup_floor |-> lookup_rail == code_of_rail(need_of(floor_max_i)), clk_i, rst_ni)
`endif

  // ==========================================================================
  // Cover points
  // ==========================================================================
`ifndef SYNTHESIS
  // Search lower bound raised by the rail floor, which a faulted core or a
  // rail fault lifts above the rail code of the minimum ratio
  if (CORE_RAIL_EN) begin : g_floor_cover
    logic floor_raises_low;

    assign floor_raises_low = lookup_min && (rail_floor_i > lookup_rail);

    `MVP_COVER(c_rail_floor_raises_low, floor_raises_low, clk_i, rst_ni)
  end
`endif

endmodule
