// ============================================================================
// mvp_dvfs_codes.sv : scanned core code targets for per-core rails
// ============================================================================

module mvp_dvfs_codes
  import mvp_pkg::*;
#(
    parameter int unsigned NUM_CORES = 16
) (
    input  logic                      clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // VMAX and RATIO_MIN are applied elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input  vf_group_t                 vf_active_i,
    input  vf_group_t                 vf_shadow_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      adopting_i,
    input  logic                      table_change_i,
    input  ratio_t    [NUM_CORES-1:0] key_ratio_i,
    input  ratio_t    [NUM_CORES-1:0] frequency_i,
    output vcode_t    [NUM_CORES-1:0] code_o,
    output logic      [NUM_CORES-1:0] valid_o,
    output logic      [NUM_CORES-1:0] at_frequency_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Local types
  // ==========================================================================
  localparam int unsigned IndexW = $clog2(NUM_CORES);
  localparam int unsigned NeedW = VcodeW + 1;

  typedef logic [IndexW-1:0] index_t;
  typedef logic [NeedW-1:0] need_t;

  function automatic vcode_t saturate(input need_t need);
    return need[VcodeW] ? '1 : need[VcodeW-1:0];
  endfunction

  // ==========================================================================
  // Validity
  // ==========================================================================
  // A code is valid while it was looked up under the present group for the
  // ratio the core asks for now. Codes are found one core per cycle, lowest
  // core first, in two stages: pick, then lookup and write.
  vcode_t [NUM_CORES-1:0] code_q;
  ratio_t [NUM_CORES-1:0] ratio_q;
  logic   [NUM_CORES-1:0] fresh_q;
  logic   [NUM_CORES-1:0] valid;
  logic   [NUM_CORES-1:0] wanted;
  logic                   pick_busy_q;
  index_t                 pick_index_q;
  ratio_t                 pick_ratio_q;
  logic                   pick_any;
  index_t                 pick_index;
  logic                   pick_en;
  logic                   pick_clk;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      valid[core]  = fresh_q[core] && (ratio_q[core] == key_ratio_i[core]);
      wanted[core] = !valid[core] && !(pick_busy_q && (pick_index_q == index_t'(core)));
    end
  end

  always_comb begin
    pick_any   = 1'b0;
    pick_index = '0;
    for (int core = NUM_CORES - 1; core >= 0; core--) begin
      if (wanted[core]) begin
        pick_any   = 1'b1;
        pick_index = index_t'(core);
      end
    end
  end

  // ==========================================================================
  // Pick stage
  // ==========================================================================
  assign pick_en = pick_any || pick_busy_q;

  mvp_clock_gate u_pick_gate (
      .clk_i    (clk_i),
      .en_i     (pick_en),
      .test_en_i(1'b0),
      .clk_o    (pick_clk)
  );

  always_ff @(posedge pick_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_busy_q  <= 1'b0;
      pick_index_q <= '0;
      pick_ratio_q <= '0;
    end else begin
      pick_busy_q  <= pick_any && !table_change_i;
      pick_index_q <= pick_index;
      pick_ratio_q <= key_ratio_i[pick_index];
    end
  end

  // ==========================================================================
  // Lookup stage
  // ==========================================================================
  // While adopting the code covers both groups
  need_t  need_active;
  need_t  need_shadow;
  vcode_t need_code;
  logic   write;

  assign need_active = need_t'(vf_active_i.codes[pick_ratio_q]) + need_t'(vf_active_i.guard);
  assign need_shadow = need_t'(vf_shadow_i.codes[pick_ratio_q]) + need_t'(vf_shadow_i.guard);
  assign need_code = saturate(
      (adopting_i && (need_shadow > need_active)) ? need_shadow : need_active
  );
  assign write = pick_busy_q && !table_change_i;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    vcode_t code;
    ratio_t ratio;
    logic   write_core;
    logic   code_clk;

    assign write_core = write && (pick_index_q == index_t'(core));

    mvp_clock_gate u_code_gate (
        .clk_i    (clk_i),
        .en_i     (write_core),
        .test_en_i(1'b0),
        .clk_o    (code_clk)
    );

    always_ff @(posedge code_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        code  <= BootVcode;
        ratio <= BootRatio;
      end else begin
        code  <= need_code;
        ratio <= pick_ratio_q;
      end
    end

    assign code_q[core]  = code;
    assign ratio_q[core] = ratio;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fresh_q[core] <= 1'b0;
      end else if (table_change_i) begin
        fresh_q[core] <= 1'b0;
      end else if (write_core) begin
        fresh_q[core] <= 1'b1;
      end
    end
  end

  // Looked up for the core's f, under the present group
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      at_frequency_o[core] = fresh_q[core] && (ratio_q[core] == frequency_i[core]);
    end
  end

  assign code_o  = code_q;
  assign valid_o = valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_assert
    need_t expected_active;
    need_t expected_shadow;
    need_t expected;

    assign expected_active = need_t'(vf_active_i.codes[key_ratio_i[core]]) +
        need_t'(vf_active_i.guard);
    assign expected_shadow = need_t'(vf_shadow_i.codes[key_ratio_i[core]]) +
        need_t'(vf_shadow_i.guard);
    assign expected = (adopting_i && (expected_shadow > expected_active)) ? expected_shadow :
        expected_active;

    // A valid code is the need of the ratio asked for
    `MVP_ASSERT(a_code_exact, valid_o[core] |-> (code_o[core] == saturate(expected)), clk_i, rst_ni)
  end
`endif

endmodule
