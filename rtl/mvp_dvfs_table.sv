// ============================================================================
// mvp_dvfs_table.sv : shared V/F table search and rail lookup
// ============================================================================

module mvp_dvfs_table
  import mvp_pkg::*;
#(
    parameter bit CORE_RAIL_EN = 1'b1
) (
    input  logic      clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // The minimum ratios are applied by the target clamp
    /* verilator lint_off UNUSEDSIGNAL */
    input  vf_group_t vf_active_i,
    input  vf_group_t vf_shadow_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      table_change_i,
    input  logic      adopt_start_i,
    input  logic      adopting_i,
    input  logic      pend_search_i,
    input  vcode_t    rail_ack_i,
    input  vcode_t    rail_target_i,
    input  ratio_t    rail_ratio_i,
    output vcode_t    rail_code_o,
    output logic      cap_search_o,
    output ratio_t    rmax_o,
    output logic      rmax_valid_o,
    output ratio_t    cap_o,
    output logic      cap_valid_o,
    output ratio_t    ack_top_o,
    output logic      ack_valid_o,
    output ratio_t    pend_top_o,
    output logic      pend_valid_o,
    output logic      limit_found_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Local types
  // ==========================================================================
  localparam int unsigned NeedW = VcodeW + 1;

  typedef logic [NeedW-1:0] need_t;

  typedef enum logic [1:0] {
    SearchRmax = 2'd0,
    SearchCap  = 2'd1,
    SearchAck  = 2'd2,
    SearchPend = 2'd3
  } search_e;

  localparam ratio_t FirstStep = ratio_t'(1) << (RatioW - 1);


  // Code less guard band, with the borrow in the top bit
  function automatic need_t room_of(input vcode_t code, input vcode_t guard);
    return need_t'(code) - need_t'(guard);
  endfunction

  function automatic logic fits(input vcode_t code, input need_t room);
    return !room[VcodeW] && (code <= room[VcodeW-1:0]);
  endfunction

  // ==========================================================================
  // Search engine
  // ==========================================================================
  // Each search finds the highest ratio whose code plus guard band is at or
  // below a key code, one bit of the ratio per cycle, through one lookup port
  // on each table. The cap search asks both tables under the lower VMAX.
  logic    busy_q;
  search_e client_q;
  search_e client_d;
  vcode_t  key_q;
  vcode_t  key_d;
  ratio_t  index_q;
  ratio_t  step_q;
  ratio_t  probe;
  vcode_t  vmax_low;
  need_t   room_active;
  need_t   room_shadow;
  vcode_t  probe_active;
  vcode_t  probe_shadow;
  logic    probe_fits;
  ratio_t  found;
  logic    start;
  logic    finish;
  logic    engine_en;
  logic    engine_clk;

  // Results and the keys they were found for
  ratio_t  rmax_q;
  ratio_t  cap_q;
  ratio_t  ack_top_q;
  vcode_t  ack_key_q;
  ratio_t  pend_top_q;
  vcode_t  pend_key_q;
  logic    rmax_done_q;
  logic    cap_done_q;
  logic    ack_done_q;
  logic    pend_done_q;
  logic    need_rmax;
  logic    need_cap;
  logic    need_ack;
  logic    need_pend;
  logic    result_clk;

  assign vmax_low = (vf_shadow_i.vmax < vf_active_i.vmax) ? vf_shadow_i.vmax : vf_active_i.vmax;

  // With per-core rails RMAX and the cap leave HEADROOM under VMAX, the
  // larger of the two for the cap. The commit check keeps both keys from
  // going below zero.
  vcode_t headroom_active;
  vcode_t headroom_high;
  vcode_t rmax_key;
  vcode_t cap_key;

  assign headroom_active = CORE_RAIL_EN ? vf_active_i.headroom : '0;
  assign headroom_high = (CORE_RAIL_EN && (vf_shadow_i.headroom > headroom_active)) ?
      vf_shadow_i.headroom : headroom_active;
  assign rmax_key = (vf_active_i.vmax > headroom_active) ? vf_active_i.vmax - headroom_active : '0;
  assign cap_key = (vmax_low > headroom_high) ? vmax_low - headroom_high : '0;

  assign ack_valid_o = ack_done_q && (ack_key_q == rail_ack_i);
  assign pend_valid_o = pend_done_q && (pend_key_q == rail_target_i);

  assign need_rmax = !rmax_done_q;
  assign need_cap = adopting_i && !cap_done_q;
  // The rail's own ratio limit is not used with per-core rails
  assign need_ack = !CORE_RAIL_EN && !ack_valid_o;
  assign need_pend = pend_search_i && !pend_valid_o;

  // A table change abandons the search in flight
  assign start = !busy_q && !table_change_i && (need_rmax || need_cap || need_ack || need_pend);
  assign finish = busy_q && step_q[0] && !table_change_i;

  always_comb begin
    client_d = SearchPend;
    key_d    = rail_target_i;
    if (need_rmax) begin
      client_d = SearchRmax;
      key_d    = rmax_key;
    end else if (need_cap) begin
      client_d = SearchCap;
      key_d    = cap_key;
    end else if (need_ack) begin
      client_d = SearchAck;
      key_d    = rail_ack_i;
    end
  end

  // Probe
  assign probe = index_q | step_q;
  assign room_active = room_of(key_q, vf_active_i.guard);
  assign room_shadow = room_of(key_q, vf_shadow_i.guard);
  assign probe_active = vf_active_i.codes[probe];
  assign probe_fits = fits(
      probe_active, room_active
  ) && ((client_q != SearchCap) || fits(
      probe_shadow, room_shadow
  ));
  assign found = probe_fits ? probe : index_q;

  assign engine_en = start || busy_q;

  mvp_clock_gate u_engine_gate (
      .clk_i    (clk_i),
      .en_i     (engine_en),
      .test_en_i(1'b0),
      .clk_o    (engine_clk)
  );

  always_ff @(posedge engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      client_q <= SearchRmax;
      key_q    <= '0;
      index_q  <= '0;
      step_q   <= '0;
    end else if (start) begin
      busy_q   <= 1'b1;
      client_q <= client_d;
      key_q    <= key_d;
      index_q  <= '0;
      step_q   <= FirstStep;
    end else begin
      busy_q  <= busy_q && !finish && !table_change_i;
      index_q <= found;
      step_q  <= step_q >> 1;
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  mvp_clock_gate u_result_gate (
      .clk_i    (clk_i),
      .en_i     (finish),
      .test_en_i(1'b0),
      .clk_o    (result_clk)
  );

  always_ff @(posedge result_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rmax_q     <= '0;
      cap_q      <= '0;
      ack_top_q  <= '0;
      ack_key_q  <= '0;
      pend_top_q <= '0;
      pend_key_q <= '0;
    end else begin
      unique case (client_q)
        SearchRmax: rmax_q <= found;
        SearchCap:  cap_q <= found;
        SearchAck: begin
          ack_top_q <= found;
          ack_key_q <= key_q;
        end
        default: begin
          pend_top_q <= found;
          pend_key_q <= key_q;
        end
      endcase
    end
  end

  // The cap is found again at every adoption, and everything after a change
  // of the active group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmax_done_q <= 1'b0;
      cap_done_q  <= 1'b0;
      ack_done_q  <= 1'b0;
      pend_done_q <= 1'b0;
    end else if (table_change_i) begin
      rmax_done_q <= 1'b0;
      cap_done_q  <= 1'b0;
      ack_done_q  <= 1'b0;
      pend_done_q <= 1'b0;
    end else begin
      if (adopt_start_i) begin
        cap_done_q <= 1'b0;
      end
      if (finish) begin
        unique case (client_q)
          SearchRmax: rmax_done_q <= 1'b1;
          SearchCap:  cap_done_q <= 1'b1;
          SearchAck:  ack_done_q <= 1'b1;
          default:    pend_done_q <= 1'b1;
        endcase
      end
    end
  end

  assign rmax_o        = rmax_q;
  assign rmax_valid_o  = rmax_done_q;
  assign cap_o         = cap_q;
  assign cap_valid_o   = cap_done_q;
  assign ack_top_o     = ack_top_q;
  assign pend_top_o    = pend_top_q;

  // RMAX or the cap loads at the end of this cycle
  assign limit_found_o = finish && ((client_q == SearchRmax) || (client_q == SearchCap));

  // ==========================================================================
  // Rail code lookup
  // ==========================================================================
  // The need of the highest ratio. While adopting, the ratio is capped and
  // the need covers both tables. The shadow port serves the cap search first,
  // so the code follows the probe while that search runs.
  ratio_t rail_ratio;
  ratio_t shadow_ratio;
  need_t  rail_need_active;
  need_t  rail_need_shadow;
  need_t  rail_need;

  assign cap_search_o     = busy_q && (client_q == SearchCap);
  assign rail_ratio       = (adopting_i && (rail_ratio_i > cap_q)) ? cap_q : rail_ratio_i;
  assign shadow_ratio     = cap_search_o ? probe : rail_ratio;
  assign probe_shadow     = vf_shadow_i.codes[shadow_ratio];

  assign rail_need_active = need_t'(vf_active_i.codes[rail_ratio]) + need_t'(vf_active_i.guard);
  assign rail_need_shadow = need_t'(probe_shadow) + need_t'(vf_shadow_i.guard);

  always_comb begin
    rail_need = rail_need_active;
    if (adopting_i && (rail_need_shadow > rail_need_active)) begin
      rail_need = rail_need_shadow;
    end
    rail_code_o = rail_need[VcodeW] ? '1 : rail_need[VcodeW-1:0];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  function automatic need_t need_of(input vf_table_t codes, input vcode_t guard,
                                    input ratio_t ratio);
    return need_t'(codes[ratio]) + need_t'(guard);
  endfunction

  // Highest ratio legal at a code under one table, from the whole table
  function automatic ratio_t top_of(input vf_table_t codes, input vcode_t guard,
                                    input vcode_t code);
    ratio_t top;
    top = '0;
    for (int r = 0; r < NumRatios; r++) begin
      if (need_of(codes, guard, ratio_t'(r)) <= need_t'(code)) begin
        top = ratio_t'(r);
      end
    end
    return top;
  endfunction

  ratio_t cap_active;
  ratio_t cap_shadow;
  ratio_t cap_expected;

  assign cap_active   = top_of(vf_active_i.codes, vf_active_i.guard, cap_key);
  assign cap_shadow   = top_of(vf_shadow_i.codes, vf_shadow_i.guard, cap_key);
  assign cap_expected = (cap_active < cap_shadow) ? cap_active : cap_shadow;

  // The search relies on non-decreasing tables
  `MVP_ASSERT(a_active_rising, vf_rising(vf_active_i.codes), clk_i, rst_ni)
  `MVP_ASSERT(a_shadow_rising, adopting_i |-> vf_rising(vf_shadow_i.codes), clk_i, rst_ni)

  // Every valid result is the highest legal ratio for its key, and ratio 0
  // is legal there
  `MVP_ASSERT(a_rmax_exact, rmax_valid_o |-> (rmax_o == top_of(
                            vf_active_i.codes, vf_active_i.guard, rmax_key)) && (need_of(
                            vf_active_i.codes, vf_active_i.guard, '0) <= need_t'(rmax_key)), clk_i,
              rst_ni)
  `MVP_ASSERT(a_ack_exact, ack_valid_o |-> (ack_top_o == top_of(
                           vf_active_i.codes, vf_active_i.guard, rail_ack_i)) && (need_of(
                           vf_active_i.codes, vf_active_i.guard, '0) <= need_t'(rail_ack_i)),
              clk_i, rst_ni)
  `MVP_ASSERT(a_pend_exact, pend_valid_o |-> (pend_top_o == top_of(
                            vf_active_i.codes, vf_active_i.guard, rail_target_i)) && (need_of(
                            vf_active_i.codes, vf_active_i.guard, '0) <= need_t'(rail_target_i)),
              clk_i, rst_ni)

  // The register file refuses a group in which no ratio fits both tables
  // under the lower VMAX, so the cap always has a legal ratio 0
  `MVP_ASSERT(a_cap_ratio_zero, adopting_i |-> (need_of(vf_active_i.codes, vf_active_i.guard, '0
                                ) <= need_t'(cap_key)) && (need_of(
                                vf_shadow_i.codes, vf_shadow_i.guard, '0) <= need_t'(cap_key)),
              clk_i, rst_ni)
  `MVP_ASSERT(a_cap_exact, adopting_i && cap_valid_o |-> (cap_o == cap_expected), clk_i, rst_ni)
`endif

  // ==========================================================================
  // Proof invariants
  // ==========================================================================
  // Named signals outside the SYNTHESIS guard, because Yosys reads the RTL
  // with SYNTHESIS defined and the proof wrappers assert them by name.
  // Synthesis removes them as unloaded.
  function automatic logic fits_key(input vf_table_t codes, input vcode_t guard,
                                    input ratio_t ratio, input vcode_t key);
    return {1'b0, codes[ratio]} + {1'b0, guard} <= {1'b0, key};
  endfunction

  logic index_fits;
  logic index_fits_shadow;
  logic rmax_fits;
  logic ack_fits;
  logic pend_fits;
  logic cap_fits;
  logic cap_fits_shadow;
  logic search_sound;
  logic results_sound;
  logic key_held;

  assign index_fits = fits_key(vf_active_i.codes, vf_active_i.guard, index_q, key_q);
  assign index_fits_shadow = fits_key(vf_shadow_i.codes, vf_shadow_i.guard, index_q, key_q);
  assign rmax_fits = fits_key(vf_active_i.codes, vf_active_i.guard, rmax_q, rmax_key);
  assign ack_fits = fits_key(vf_active_i.codes, vf_active_i.guard, ack_top_q, ack_key_q);
  assign pend_fits = fits_key(vf_active_i.codes, vf_active_i.guard, pend_top_q, pend_key_q);
  assign cap_fits = fits_key(vf_active_i.codes, vf_active_i.guard, cap_q, cap_key);
  assign cap_fits_shadow = fits_key(vf_shadow_i.codes, vf_shadow_i.guard, cap_q, cap_key);

  // Every partial result fits its key, under both tables for the cap
  assign search_sound = !busy_q || (index_fits && ((client_q != SearchCap) || index_fits_shadow));

  assign results_sound = (!rmax_done_q || rmax_fits) && (!ack_done_q || ack_fits)
      && (!pend_done_q || pend_fits)
      && (!(adopting_i && cap_done_q) || (cap_fits && cap_fits_shadow));

  // One step bit at a time, and the RMAX and cap searches run on the VMAX
  // they started with, the cap search only while adopting
  assign key_held = !busy_q || (((step_q & (step_q - ratio_t'(1))) == '0) && (step_q != '0)
      && ((client_q != SearchRmax) || (!rmax_done_q && (key_q == rmax_key)))
      && ((client_q != SearchCap) || (adopting_i && !cap_done_q && (key_q == cap_key))));

  `MVP_ASSERT(a_search_sound, search_sound, clk_i, rst_ni)
  `MVP_ASSERT(a_results_sound, results_sound, clk_i, rst_ni)
  `MVP_ASSERT(a_key_held, key_held, clk_i, rst_ni)

endmodule
