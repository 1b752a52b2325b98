// ============================================================================
// mvp_fv_clock_gate.sv : integrated clock-gate cell model for proofs
// ============================================================================

// Stands in for rtl/mvp_clock_gate.sv in the proofs only. The latch and gate
// are written in the form that formalff -declockgate turns into a clock
// enable, so every proof runs on the one global clock.
module mvp_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  logic enable_latched;

  always_latch begin
    if (!clk_i) begin
      enable_latched = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & enable_latched;

endmodule
