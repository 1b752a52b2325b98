// ============================================================================
// mvp_regfile_pkg.sv : register file internal types
// ============================================================================

package mvp_regfile_pkg;

  import mvp_pkg::*;

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    AccNone,
    AccRo,
    AccRw,
    AccW1c,
    AccW1s,
    AccWo
  } access_e;

  typedef struct packed {
    access_e access;
    logic            removed;
    logic            shadow;
    group_e          group;
  } decode_t;

  localparam decode_t DecodeNone = '{
      access : AccNone,
      removed: 1'b0,
      shadow: 1'b0,
      group: GroupVf
  };

  // --------------------------------------------------------------------------
  // Shadow groups
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned NumGroups  = 3;
  localparam int unsigned WordIdxW   = 4;
  localparam int unsigned WeightIdxW = 5;
  // verilog_format: on

  // One bit per group, as in COMMIT
  typedef logic [NumGroups-1:0] group_set_t;

  // Word of the limit or V/F group and entry of the weights, from the address
  // verilog_format: off
  typedef logic [WordIdxW-1:0]   word_idx_t;
  typedef logic [WeightIdxW-1:0] weight_idx_t;
  // verilog_format: on

  typedef logic [LimitWords-1:0][31:0] limit_words_t;

endpackage
