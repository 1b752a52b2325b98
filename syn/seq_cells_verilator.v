// ============================================================================
// seq_cells_verilator.v : ASAP7 sequential cells for Verilator netlist runs
// ============================================================================

`timescale 1ns / 10ps

// ----------------------------------------------------------------------------
// Flip-flops
// ----------------------------------------------------------------------------
// The platform models build these from sequential UDPs. The simulator
// updates a UDP output with a blocking assignment, so a flop that reads
// another flop on the same edge can take its new value. These models update
// with non-blocking assignments and otherwise follow the platform tables.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(posedge CLK) Q <= D;
endmodule

module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(posedge CLK) QN <= !D;
endmodule

module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= !D;
  end

  // The netlist ties one of the two high. Both low, and the release order
  // after it, are not modelled, so that case stops the run.
  always @(negedge RESETN or negedge SETN) begin
    if (!RESETN && !SETN) $fatal(1, "%m: SETN and RESETN both low");
  end
endmodule

// ----------------------------------------------------------------------------
// Clock gate
// ----------------------------------------------------------------------------
module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable;

  always @(*) begin
    if (!CLK) enable = ENA | SE;
  end

  assign GCLK = CLK & enable;
endmodule
