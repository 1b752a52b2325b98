// ============================================================================
// flop_models.sv : counting models of the Yosys flop cells
// ============================================================================

import "DPI-C" function int mvp_activity_register(
  input string name,
  input int    width
);
import "DPI-C" function void mvp_activity_load(input int group);

// ----------------------------------------------------------------------------
// Plain and enabled flops
// ----------------------------------------------------------------------------
module mvp_activity_dff #(
    parameter WIDTH        = 0,
    parameter CLK_POLARITY = 1'b1
) (
    input                  CLK,
    input      [WIDTH-1:0] D,
    output reg [WIDTH-1:0] Q
);
  wire pos_clk = CLK == CLK_POLARITY;
  int  group;

  initial group = mvp_activity_register($sformatf("%m"), WIDTH);

  always @(posedge pos_clk) begin
    Q <= D;
    mvp_activity_load(group);
  end
endmodule

module mvp_activity_dffe #(
    parameter WIDTH        = 0,
    parameter CLK_POLARITY = 1'b1,
    parameter EN_POLARITY  = 1'b1
) (
    input                  CLK,
    input                  EN,
    input      [WIDTH-1:0] D,
    output reg [WIDTH-1:0] Q
);
  wire pos_clk = CLK == CLK_POLARITY;
  int  group;

  initial group = mvp_activity_register($sformatf("%m"), WIDTH);

  always @(posedge pos_clk) begin
    if (EN == EN_POLARITY) begin
      Q <= D;
      mvp_activity_load(group);
    end
  end
endmodule

// ----------------------------------------------------------------------------
// Asynchronous reset
// ----------------------------------------------------------------------------
module mvp_activity_adff #(
    parameter WIDTH         = 0,
    parameter CLK_POLARITY  = 1'b1,
    parameter ARST_POLARITY = 1'b1,
    parameter ARST_VALUE    = 0
) (
    input                  CLK,
    input                  ARST,
    input      [WIDTH-1:0] D,
    output reg [WIDTH-1:0] Q
);
  wire pos_clk = CLK == CLK_POLARITY;
  wire pos_arst = ARST == ARST_POLARITY;
  int  group;

  initial group = mvp_activity_register($sformatf("%m"), WIDTH);

  always @(posedge pos_clk, posedge pos_arst) begin
    if (pos_arst) begin
      Q <= ARST_VALUE;
    end else begin
      Q <= D;
      mvp_activity_load(group);
    end
  end
endmodule

module mvp_activity_adffe #(
    parameter WIDTH         = 0,
    parameter CLK_POLARITY  = 1'b1,
    parameter EN_POLARITY   = 1'b1,
    parameter ARST_POLARITY = 1'b1,
    parameter ARST_VALUE    = 0
) (
    input                  CLK,
    input                  ARST,
    input                  EN,
    input      [WIDTH-1:0] D,
    output reg [WIDTH-1:0] Q
);
  wire pos_clk = CLK == CLK_POLARITY;
  wire pos_arst = ARST == ARST_POLARITY;
  int  group;

  initial group = mvp_activity_register($sformatf("%m"), WIDTH);

  always @(posedge pos_clk, posedge pos_arst) begin
    if (pos_arst) begin
      Q <= ARST_VALUE;
    end else if (EN == EN_POLARITY) begin
      Q <= D;
      mvp_activity_load(group);
    end
  end
endmodule

// ----------------------------------------------------------------------------
// Synchronous reset
// ----------------------------------------------------------------------------
// A synchronous reset is a load, so it counts as one.
module mvp_activity_sdff #(
    parameter WIDTH         = 0,
    parameter CLK_POLARITY  = 1'b1,
    parameter SRST_POLARITY = 1'b1,
    parameter SRST_VALUE    = 0
) (
    input                  CLK,
    input                  SRST,
    input      [WIDTH-1:0] D,
    output reg [WIDTH-1:0] Q
);
  wire pos_clk = CLK == CLK_POLARITY;
  wire pos_srst = SRST == SRST_POLARITY;
  int  group;

  initial group = mvp_activity_register($sformatf("%m"), WIDTH);

  always @(posedge pos_clk) begin
    Q <= pos_srst ? SRST_VALUE : D;
    mvp_activity_load(group);
  end
endmodule

// Reset ahead of the enable
module mvp_activity_sdffe #(
    parameter WIDTH         = 0,
    parameter CLK_POLARITY  = 1'b1,
    parameter EN_POLARITY   = 1'b1,
    parameter SRST_POLARITY = 1'b1,
    parameter SRST_VALUE    = 0
) (
    input                  CLK,
    input                  SRST,
    input                  EN,
    input      [WIDTH-1:0] D,
    output reg [WIDTH-1:0] Q
);
  wire pos_clk = CLK == CLK_POLARITY;
  wire pos_srst = SRST == SRST_POLARITY;
  int  group;

  initial group = mvp_activity_register($sformatf("%m"), WIDTH);

  always @(posedge pos_clk) begin
    if (pos_srst) begin
      Q <= SRST_VALUE;
      mvp_activity_load(group);
    end else if (EN == EN_POLARITY) begin
      Q <= D;
      mvp_activity_load(group);
    end
  end
endmodule

// Reset only under the enable
module mvp_activity_sdffce #(
    parameter WIDTH         = 0,
    parameter CLK_POLARITY  = 1'b1,
    parameter EN_POLARITY   = 1'b1,
    parameter SRST_POLARITY = 1'b1,
    parameter SRST_VALUE    = 0
) (
    input                  CLK,
    input                  SRST,
    input                  EN,
    input      [WIDTH-1:0] D,
    output reg [WIDTH-1:0] Q
);
  wire pos_clk = CLK == CLK_POLARITY;
  wire pos_srst = SRST == SRST_POLARITY;
  int  group;

  initial group = mvp_activity_register($sformatf("%m"), WIDTH);

  always @(posedge pos_clk) begin
    if (EN == EN_POLARITY) begin
      Q <= pos_srst ? SRST_VALUE : D;
      mvp_activity_load(group);
    end
  end
endmodule
