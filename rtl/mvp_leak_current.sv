// ============================================================================
// mvp_leak_current.sv : core leakage, package power and current
// ============================================================================

module mvp_leak_current
  import mvp_pkg::*;
#(
    parameter int unsigned NUM_CORES        = 16,
    parameter bit          CURRENT_LIMIT_EN = 1'b1,
    parameter bit          CORE_RAIL_EN     = 1'b1
) (
    input  logic                        clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion disable clauses read rst_ni, which Verilator counts as a
    // synchronous use beside the asynchronous flop resets
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        interval_start_i,
    input  cycle_t                      cycle_i,
    input  leak_cfg_t                   leak_cfg_i,
    input  vcode_t                      rail_code_i,
    // Unused without per-core rails
    /* verilator lint_off UNUSEDSIGNAL */
    input  vcode_t      [NUM_CORES-1:0] core_vcode_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  temp_filt_t  [NUM_CORES-1:0] temp_i,
    output logic                        eval_req_valid_o,
    input  logic                        eval_req_ready_i,
    output eval_req_t                   eval_req_o,
    input  logic                        eval_rsp_valid_i,
    input  eval_rsp_t                   eval_rsp_i,
    input  logic                        dyn_valid_i,
    input  core_power_t                 dyn_i,
    input  logic                        est_done_i,
    output power_t      [NUM_CORES-1:0] leak_power_o,
    output current_t    [NUM_CORES-1:0] core_current_o,
    output power_t      [NUM_CORES-1:0] temp_factor_o,
    output logic                        pkg_valid_o,
    output power_t                      pkg_power_o,
    output current_t                    pkg_current_o,
    output cycle_t                      busy_end_o,
    output vcode_t                      rail_code_o
);

  `include "mvp_assert.svh"

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned CoefW     = 16;
  localparam int unsigned OperandAW = PowerW + 1;
  localparam int unsigned OperandBW = EvalArgW + 1;
  localparam int unsigned SplitW    = 9;
  localparam int unsigned PartLowW  = OperandAW + SplitW + 1;
  localparam int unsigned PartHighW = OperandAW + OperandBW - SplitW;
  localparam int unsigned TempDiffW = TempW + TempFracW + 1;
  localparam int unsigned RailDiffW = VcodeW + 1;
  localparam int unsigned RailTermW = CoefW + RailDiffW;
  localparam int unsigned ExpLsb    = TempFracW;
  localparam int unsigned ExpIntLsb = ExpLsb + EvalArgW;
  localparam int unsigned ExpIntW   = 10;
  localparam int unsigned ScaledW   = PowerW + EvalResW;
  localparam int unsigned SumW      = ScaledW;
  localparam int unsigned ShiftW    = 6;
  localparam int unsigned ExpoW     = 3;
  localparam int unsigned VoltsW    = 16;
  localparam int unsigned VoltsLsb  = 12;
  // verilog_format: on

  typedef logic signed [OperandAW-1:0] operand_a_t;
  typedef logic signed [OperandBW-1:0] operand_b_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [ExpIntW-1:0] exp_int_t;
  // verilog_format: off
  typedef logic [ScaledW-1:0]  scaled_t;
  typedef logic [EvalTagW-1:0] tag_t;
  typedef logic [EvalResW-1:0] result_t;
  // verilog_format: on

  typedef enum logic [2:0] {
    OpRailTerm  = 3'd0,
    OpTempTerm  = 3'd1,
    OpLeak      = 3'd2,
    OpCurrent   = 3'd3,
    OpThetaTerm = 3'd4,
    OpRailVolts = 3'd5,
    OpPkgPower  = 3'd6
  } op_e;

  // Exponent terms of one core, in issue order
  typedef enum logic [1:0] {
    TermRail  = 2'd0,
    TermTemp  = 2'd1,
    TermTheta = 2'd2
  } term_e;

  // Work item in the shared multiplier pipeline
  typedef struct packed {
    op_e      op;
    tag_t     core;
    exp_int_t exponent;
    logic     theta;
    logic     unit;
    logic     zero;
  } slot_t;

  // verilog_format: off
  localparam power_t PowerMax = '1;
  localparam tag_t LastCore   = tag_t'(NUM_CORES - 1);
  // 2^24 / 25 rounded up, so that (v x VoltsScale) >> 12 is 4096 v / 25
  // rounded down for every code
  localparam logic [PowerW-1:0] VoltsScale = 20'd671089;
  // verilog_format: on

  // A nonzero L0 x E is at least 2^16, so exponents from LeakSatExp up
  // saturate, and those down to LeakZeroExp shift every bit of it out
  // verilog_format: off
  localparam int LeakSatExp         = PowerW + EvalArgW - (EvalResW - 1);
  localparam int LeakZeroExp        = EvalArgW - ScaledW;
  localparam int LeakBias           = LeakSatExp - 1;
  localparam int unsigned LeakWiden = LeakBias - EvalArgW;
  localparam int unsigned WideW     = ScaledW + LeakWiden;
  // verilog_format: on

  typedef logic [ShiftW-1:0] shift_t;
  typedef logic [ExpoW-1:0] expo_t;

  function automatic power_t leak_scale(scaled_t value, exp_int_t exponent);
    logic [WideW-1:0] shifted;
    if ((value == '0) || (exponent <= exp_int_t'(LeakZeroExp))) begin
      return '0;
    end
    if (exponent >= exp_int_t'(LeakSatExp)) begin
      return PowerMax;
    end
    shifted = {value, LeakWiden'(0)} >> shift_t'(exp_int_t'(LeakBias) - exponent);
    return (shifted[WideW-1:PowerW] != '0) ? PowerMax : shifted[PowerW-1:0];
  endfunction

  function automatic expo_t msb_index(vcode_t code);
    expo_t index;
    index = '0;
    for (int bit_pos = 0; bit_pos < VcodeW; bit_pos++) begin
      if (code[bit_pos]) begin
        index = expo_t'(bit_pos);
      end
    end
    return index;
  endfunction

  // 1/x argument: the code's mantissa below its leading one
  function automatic logic [EvalArgW-1:0] mantissa(vcode_t code);
    return EvalArgW'({code, EvalArgW'(0)} >> msb_index(code));
  endfunction

  // ==========================================================================
  // Inputs sampled in cycle 0
  // ==========================================================================
  vcode_t                     rail_q;
  leak_cfg_t                  cfg_q;
  temp_filt_t [NUM_CORES-1:0] temp_q;
  logic                       clk_sample;

  mvp_clock_gate u_gate_sample (
      .clk_i    (clk_i),
      .en_i     (interval_start_i),
      .test_en_i(1'b0),
      .clk_o    (clk_sample)
  );

  // The rail code resets to the boot code because the held set copies it in
  // the first cycle after reset, before any interval has sampled it
  always_ff @(posedge clk_sample or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_q <= boot_rail_vcode(CORE_RAIL_EN);
    end else begin
      rail_q <= rail_code_i;
    end
  end

  always_ff @(posedge clk_sample) begin
    cfg_q  <= leak_cfg_i;
    temp_q <= temp_i;
  end

  assign rail_code_o = rail_q;

  vcode_t [NUM_CORES-1:0] vcode;

  if (CORE_RAIL_EN) begin : g_vcode
    vcode_t [NUM_CORES-1:0] vcode_q;

    always_ff @(posedge clk_sample) begin
      vcode_q <= core_vcode_i;
    end

    assign vcode = vcode_q;
  end else begin : g_no_vcode
    assign vcode = '0;
  end

  // ==========================================================================
  // Shared multiplier: issue
  // ==========================================================================
  // Priority: a waiting 2^f result, the rail volts once per interval, the
  // exponent terms, a core or package current, the package power. Terms
  // never issue in consecutive cycles, so each 2^f result finds a free slot
  // the cycle after it arrives and the evaluator requests they make are
  // spaced. A temperature term also waits a cycle behind its rail term,
  // because it reads the rail term's sum in the carry-save stage.
  //
  // Without per-core rails there is one rail term, then one temperature
  // term per core. With them every core has a rail term at its own code, a
  // temperature term and a temperature-factor term.
  term_e                       term_q;
  logic        [   CoreIdxW:0] next_core_q;
  logic                        volts_wait_q;
  logic                        result_wait;
  logic        [ EvalArgW-1:0] result;
  tag_t                        result_core;
  exp_int_t                    result_exponent;
  logic                        result_theta;
  logic                        current_wait;
  tag_t                        current_core;
  power_t                      current_power;
  result_t                     current_recip;
  vcode_t                      current_code;
  logic                        power_wait;
  current_t                    power_current;
  logic        [   VoltsW-1:0] volts_q;
  logic                        issue_term;
  logic                        issue_volts;
  logic                        issue_leak;
  logic                        issue_current;
  logic                        issue_power;
  logic                        issue;
  logic                        term_spaced;
  logic                        operand_valid_q;
  slot_t                       operand_slot_q;
  operand_a_t                  operand_a_q;
  operand_b_t                  operand_b_q;
  slot_t                       operand_slot_d;
  operand_a_t                  operand_a_d;
  operand_b_t                  operand_b_d;
  logic                        cores_left;
  logic        [ CoreIdxW-1:0] next_index;
  vcode_t                      term_code;
  logic signed [TempDiffW-1:0] temp_diff;
  logic signed [RailDiffW-1:0] rail_diff;
  logic                        clk_operand;

  assign next_index = next_core_q[CoreIdxW-1:0];
  assign cores_left = (next_core_q < (CoreIdxW + 1)'(NUM_CORES));
  assign term_code = CORE_RAIL_EN ? vcode[next_index] : rail_q;
  assign temp_diff = $signed({1'b0, temp_q[next_index]}) - $signed({1'b0, cfg_q.t0, TempFracW'(0)});
  assign rail_diff = $signed({1'b0, term_code}) - $signed({1'b0, cfg_q.v0});
  assign current_code = CORE_RAIL_EN ? vcode[current_core] : rail_q;

  assign term_spaced = !(operand_valid_q
      && (operand_slot_q.op inside {OpRailTerm, OpTempTerm, OpThetaTerm}));

  assign issue_leak = result_wait;
  assign issue_volts = CORE_RAIL_EN && !issue_leak && volts_wait_q;
  assign issue_term = !issue_leak && !issue_volts && cores_left && term_spaced;
  assign issue_current = (CURRENT_LIMIT_EN || CORE_RAIL_EN) && !issue_leak && !issue_volts
      && !issue_term && current_wait;
  assign issue_power = CORE_RAIL_EN && !issue_leak && !issue_volts && !issue_term
      && !current_wait && power_wait;
  assign issue = issue_leak || issue_volts || issue_term || issue_current || issue_power;

  always_comb begin
    operand_slot_d = '{
        op: OpLeak,
        core: result_core,
        exponent: result_exponent,
        theta: result_theta,
        unit: 1'b0,
        zero: 1'b0
    };
    operand_a_d = operand_a_t'({1'b0, cfg_q.l0});
    operand_b_d = operand_b_t'({1'b0, result});
    if (issue_volts) begin
      operand_slot_d.op = OpRailVolts;
      operand_a_d       = operand_a_t'({1'b0, VoltsScale});
      operand_b_d       = operand_b_t'({1'b0, rail_q});
    end else if (issue_term) begin
      operand_slot_d = '{
          op: OpTempTerm,
          core: next_index,
          exponent: '0,
          theta: 1'b0,
          unit: 1'b0,
          zero: 1'b0
      };
      operand_a_d = operand_a_t'($signed(cfg_q.coef_t));
      operand_b_d = operand_b_t'(temp_diff);
      if (term_q == TermRail) begin
        operand_slot_d.op = OpRailTerm;
        operand_a_d       = operand_a_t'($signed(cfg_q.coef_v));
        operand_b_d       = operand_b_t'(rail_diff);
      end else if (term_q == TermTheta) begin
        operand_slot_d.op = OpThetaTerm;
      end
    end else if (issue_current) begin
      operand_slot_d = '{
          op: OpCurrent,
          core: current_core,
          exponent: exp_int_t'(msb_index(current_code)),
          theta: 1'b0,
          unit: current_recip[EvalArgW],
          zero: (current_code == '0)
      };
      operand_a_d = operand_a_t'({1'b0, current_power});
      operand_b_d = operand_b_t'({1'b0, current_recip[EvalArgW-1:0]});
    end else if (issue_power) begin
      operand_slot_d.op = OpPkgPower;
      operand_a_d       = operand_a_t'({1'b0, power_current});
      operand_b_d       = operand_b_t'({1'b0, volts_q});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_q       <= TermRail;
      next_core_q  <= (CoreIdxW + 1)'(NUM_CORES);
      volts_wait_q <= 1'b0;
    end else if (interval_start_i) begin
      term_q       <= TermRail;
      next_core_q  <= '0;
      volts_wait_q <= CORE_RAIL_EN;
    end else begin
      if (issue_volts) begin
        volts_wait_q <= 1'b0;
      end
      if (issue_term) begin
        unique case (term_q)
          TermRail: term_q <= TermTemp;
          TermTemp: begin
            if (CORE_RAIL_EN) begin
              term_q <= TermTheta;
            end else begin
              next_core_q <= next_core_q + (CoreIdxW + 1)'(1);
            end
          end
          default: begin
            term_q      <= TermRail;
            next_core_q <= next_core_q + (CoreIdxW + 1)'(1);
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_valid_q <= 1'b0;
    end else begin
      operand_valid_q <= issue;
    end
  end

  mvp_clock_gate u_gate_operand (
      .clk_i    (clk_i),
      .en_i     (issue),
      .test_en_i(1'b0),
      .clk_o    (clk_operand)
  );

  always_ff @(posedge clk_operand) begin
    operand_slot_q <= operand_slot_d;
    operand_a_q    <= operand_a_d;
    operand_b_q    <= operand_b_d;
  end

  // ==========================================================================
  // Shared multiplier: partial products
  // ==========================================================================
  // Operand B is split at bit 9, so each half product fits the stage
  logic signed [ PartLowW-1:0] part_low;
  logic signed [PartHighW-1:0] part_high;
  logic                        part_valid_q;
  slot_t                       part_slot_q;
  logic signed [ PartLowW-1:0] part_low_q;
  logic signed [PartHighW-1:0] part_high_q;
  operand_a_t                  part_a_q;
  logic                        clk_part;

  assign part_low  = operand_a_q * $signed({1'b0, operand_b_q[SplitW-1:0]});
  assign part_high = operand_a_q * $signed(operand_b_q[OperandBW-1:SplitW]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
    end else begin
      part_valid_q <= operand_valid_q;
    end
  end

  mvp_clock_gate u_gate_part (
      .clk_i    (clk_i),
      .en_i     (operand_valid_q),
      .test_en_i(1'b0),
      .clk_o    (clk_part)
  );

  always_ff @(posedge clk_part) begin
    part_slot_q <= operand_slot_q;
    part_low_q  <= part_low;
    part_high_q <= part_high;
    part_a_q    <= operand_a_q;
  end

  // ==========================================================================
  // Shared multiplier: carry-save add
  // ==========================================================================
  // The addend is the rail term for a leakage exponent, L0 x 2^16 for a
  // leakage or temperature factor (the integer bit of E) and P x 2^16 for a
  // current whose 1/x result is exactly 1
  logic signed [RailTermW-1:0] rail_term_q;
  sum_t                        term_low;
  sum_t                        term_high;
  sum_t                        addend;
  logic                        pair_valid_q;
  slot_t                       pair_slot_q;
  sum_t                        pair_sum_q;
  sum_t                        pair_carry_q;
  logic                        clk_pair;

  always_comb begin
    unique case (part_slot_q.op)
      OpTempTerm: addend = sum_t'(rail_term_q) <<< TempFracW;
      OpLeak:     addend = sum_t'({1'b0, cfg_q.l0}) <<< EvalArgW;
      OpCurrent:  addend = part_slot_q.unit ? sum_t'(part_a_q) <<< EvalArgW : '0;
      default:    addend = '0;
    endcase
  end

  assign term_low  = sum_t'(part_low_q);
  assign term_high = sum_t'(part_high_q) <<< SplitW;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= part_valid_q;
    end
  end

  mvp_clock_gate u_gate_pair (
      .clk_i    (clk_i),
      .en_i     (part_valid_q),
      .test_en_i(1'b0),
      .clk_o    (clk_pair)
  );

  always_ff @(posedge clk_pair) begin
    pair_slot_q  <= part_slot_q;
    pair_sum_q   <= term_low ^ term_high ^ addend;
    pair_carry_q <= ((term_low & term_high) | (term_low & addend) | (term_high & addend)) << 1;
  end

  // ==========================================================================
  // Shared multiplier: carry-propagate add
  // ==========================================================================
  sum_t    sum;
  logic    sum_valid_q;
  // The unit flag is spent in the carry-save stage
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t   sum_slot_q;
  /* verilator lint_on UNUSEDSIGNAL */
  scaled_t sum_q;
  logic    rail_term_load;
  logic    scaled_load;
  logic    clk_rail_term;
  logic    clk_sum;

  assign sum            = pair_sum_q + pair_carry_q;

  assign rail_term_load = pair_valid_q && (pair_slot_q.op == OpRailTerm);
  assign scaled_load    = pair_valid_q && (pair_slot_q.op inside {OpLeak, OpCurrent, OpPkgPower});

  mvp_clock_gate u_gate_rail_term (
      .clk_i    (clk_i),
      .en_i     (rail_term_load),
      .test_en_i(1'b0),
      .clk_o    (clk_rail_term)
  );

  always_ff @(posedge clk_rail_term) begin
    rail_term_q <= sum[RailTermW-1:0];
  end

  // Rail voltage in volts with 15 fraction bits, for the package power
  if (CORE_RAIL_EN) begin : g_volts
    logic volts_load;
    logic clk_volts;

    assign volts_load = pair_valid_q && (pair_slot_q.op == OpRailVolts);

    mvp_clock_gate u_gate_volts (
        .clk_i    (clk_i),
        .en_i     (volts_load),
        .test_en_i(1'b0),
        .clk_o    (clk_volts)
    );

    always_ff @(posedge clk_volts) begin
      volts_q <= sum[VoltsLsb+:VoltsW];
    end
  end else begin : g_no_volts
    assign volts_q = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= scaled_load;
    end
  end

  mvp_clock_gate u_gate_sum (
      .clk_i    (clk_i),
      .en_i     (scaled_load),
      .test_en_i(1'b0),
      .clk_o    (clk_sum)
  );

  always_ff @(posedge clk_sum) begin
    sum_slot_q <= pair_slot_q;
    sum_q      <= sum[ScaledW-1:0];
  end

  // ==========================================================================
  // Evaluator requests and responses
  // ==========================================================================
  // Each term asks for 2^f of its exponent. With per-core rails each rail
  // term also asks for 1/x of its core code, and without them the package
  // current asks for 1/x of the rail code in cycle 1.
  logic                exp_load;
  logic                recip_load;
  logic [EvalArgW-1:0] recip_arg;
  tag_t                recip_tag;
  logic                recip_valid;
  tag_t                recip_core;

  assign exp_load = pair_valid_q && (pair_slot_q.op inside {OpTempTerm, OpThetaTerm});

  if (CORE_RAIL_EN) begin : g_core_recip
    assign recip_load = rail_term_load;
    assign recip_arg  = mantissa(vcode[pair_slot_q.core]);
    assign recip_tag  = pair_slot_q.core;
  end else if (CURRENT_LIMIT_EN) begin : g_rail_recip
    logic recip_wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        recip_wait_q <= 1'b0;
      end else begin
        recip_wait_q <= interval_start_i;
      end
    end

    assign recip_load = recip_wait_q;
    assign recip_arg  = mantissa(rail_q);
    assign recip_tag  = '0;
  end else begin : g_no_recip
    assign recip_load = 1'b0;
    assign recip_arg  = '0;
    assign recip_tag  = '0;
  end

  mvp_leak_eval #(
      .ExponentW(ExpIntW)
  ) u_eval (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .interval_start_i (interval_start_i),
      .exp_load_i       (exp_load),
      .exp_arg_i        (sum[ExpIntLsb-1:ExpLsb]),
      .exp_tag_i        (pair_slot_q.core),
      .exp_exponent_i   (sum[ExpIntLsb+:ExpIntW]),
      .exp_theta_i      (pair_slot_q.op == OpThetaTerm),
      .recip_load_i     (recip_load),
      .recip_arg_i      (recip_arg),
      .recip_tag_i      (recip_tag),
      .eval_req_valid_o (eval_req_valid_o),
      .eval_req_ready_i (eval_req_ready_i),
      .eval_req_o       (eval_req_o),
      .eval_rsp_valid_i (eval_rsp_valid_i),
      .eval_rsp_i       (eval_rsp_i),
      .result_wait_o    (result_wait),
      .result_o         (result),
      .result_tag_o     (result_core),
      .result_exponent_o(result_exponent),
      .result_theta_o   (result_theta),
      .recip_valid_o    (recip_valid),
      .recip_tag_o      (recip_core)
  );

  // ==========================================================================
  // Leakage scale and saturation
  // ==========================================================================
  logic   leak_load;
  logic   leak_valid_q;
  logic   leak_theta_q;
  tag_t   leak_core_q;
  power_t leak_q;
  logic   clk_leak;

  assign leak_load = sum_valid_q && (sum_slot_q.op == OpLeak);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_valid_q <= 1'b0;
    end else begin
      leak_valid_q <= leak_load;
    end
  end

  mvp_clock_gate u_gate_leak (
      .clk_i    (clk_i),
      .en_i     (leak_load),
      .test_en_i(1'b0),
      .clk_o    (clk_leak)
  );

  always_ff @(posedge clk_leak) begin
    leak_core_q  <= sum_slot_q.core;
    leak_theta_q <= sum_slot_q.theta;
    leak_q       <= leak_scale(sum_q, sum_slot_q.exponent);
  end

  // ==========================================================================
  // Leakage per core
  // ==========================================================================
  logic leak_write;

  assign leak_write = leak_valid_q && !leak_theta_q;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_leak_power
    logic   write;
    logic   clk_core;
    power_t power_q;

    assign write = leak_write && (leak_core_q == tag_t'(core));

    mvp_clock_gate u_gate_core (
        .clk_i    (clk_i),
        .en_i     (write),
        .test_en_i(1'b0),
        .clk_o    (clk_core)
    );

    always_ff @(posedge clk_core or negedge rst_ni) begin
      if (!rst_ni) begin
        power_q <= '0;
      end else begin
        power_q <= leak_q;
      end
    end

    assign leak_power_o[core] = power_q;
  end

  // ==========================================================================
  // Temperature factor per core
  // ==========================================================================
  // The last temperature factor is the last result of the early work, so
  // the core currents may start once it is written
  logic terms_done;

  if (CORE_RAIL_EN) begin : g_theta
    logic terms_done_q;

    for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
      logic   write;
      logic   clk_core;
      power_t factor_q;

      assign write = leak_valid_q && leak_theta_q && (leak_core_q == tag_t'(core));

      mvp_clock_gate u_gate_core (
          .clk_i    (clk_i),
          .en_i     (write),
          .test_en_i(1'b0),
          .clk_o    (clk_core)
      );

      always_ff @(posedge clk_core or negedge rst_ni) begin
        if (!rst_ni) begin
          factor_q <= '0;
        end else begin
          factor_q <= leak_q;
        end
      end

      assign temp_factor_o[core] = factor_q;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        terms_done_q <= 1'b0;
      end else if (interval_start_i) begin
        terms_done_q <= 1'b0;
      end else if (leak_valid_q && leak_theta_q && (leak_core_q == LastCore)) begin
        terms_done_q <= 1'b1;
      end
    end

    assign terms_done = terms_done_q;
  end else begin : g_no_theta
    assign temp_factor_o = '0;
    assign terms_done    = 1'b0;
  end

  // ==========================================================================
  // Core and package current, package power
  // ==========================================================================
  logic current_load;
  logic power_load;

  assign current_load = sum_valid_q && (sum_slot_q.op == OpCurrent);
  assign power_load   = sum_valid_q && (sum_slot_q.op == OpPkgPower);

  mvp_leak_package #(
      .NUM_CORES       (NUM_CORES),
      .CURRENT_LIMIT_EN(CURRENT_LIMIT_EN),
      .CORE_RAIL_EN    (CORE_RAIL_EN),
      .ProductW        (ScaledW),
      .ExponentW       (ExpIntW)
  ) u_package (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .interval_start_i  (interval_start_i),
      .cycle_i           (cycle_i),
      .dyn_valid_i       (dyn_valid_i),
      .dyn_i             (dyn_i),
      .leak_valid_i      (leak_write),
      .leak_i            (leak_q),
      .leak_power_i      (leak_power_o),
      .terms_done_i      (terms_done),
      .est_done_i        (est_done_i),
      .recip_valid_i     (recip_valid),
      .recip_tag_i       (recip_core),
      .recip_result_i    (eval_rsp_i.result),
      .current_issue_i   (issue_current),
      .power_issue_i     (issue_power),
      .product_valid_i   (current_load),
      .power_valid_i     (power_load),
      .product_i         (sum_q),
      .product_core_i    (sum_slot_q.core),
      .product_exponent_i(sum_slot_q.exponent),
      .product_zero_i    (sum_slot_q.zero),
      .current_wait_o    (current_wait),
      .current_core_o    (current_core),
      .current_power_o   (current_power),
      .current_recip_o   (current_recip),
      .power_wait_o      (power_wait),
      .power_current_o   (power_current),
      .core_current_o    (core_current_o),
      .pkg_valid_o       (pkg_valid_o),
      .pkg_power_o       (pkg_power_o),
      .pkg_current_o     (pkg_current_o),
      .busy_end_o        (busy_end_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `MVP_ASSERT(a_leak_in_window, leak_valid_q |-> cycle_i != '0 && cycle_i <= WindowCycle, clk_i,
              rst_ni)
  `MVP_ASSERT(a_one_source, $onehot0({issue_leak, issue_volts, issue_term, issue_current,
                                      issue_power}), clk_i, rst_ni)
  `MVP_ASSERT(a_terms_spaced, issue_term |-> term_spaced, clk_i, rst_ni)

`ifndef SYNTHESIS
  logic pipeline_idle;

  assign pipeline_idle = !operand_valid_q && !part_valid_q && !pair_valid_q && !sum_valid_q
      && !leak_valid_q && !result_wait;

  `MVP_ASSERT(a_idle_at_start, interval_start_i |-> pipeline_idle, clk_i, rst_ni)

  // Per-interval bookkeeping, for the schedule checks only
  logic [CoreIdxW:0] leak_count_q;
  logic              started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_count_q <= '0;
      started_q    <= 1'b0;
    end else if (interval_start_i) begin
      leak_count_q <= '0;
      started_q    <= 1'b1;
    end else if (leak_write) begin
      leak_count_q <= leak_count_q + (CoreIdxW + 1)'(1);
    end
  end

  `MVP_ASSERT(a_leak_each_interval,
              interval_start_i && started_q |-> 32'(leak_count_q) == NUM_CORES, clk_i, rst_ni)

  // With per-core rails the core currents wait for the leakage instead
  if (!CORE_RAIL_EN) begin : g_leak_first
    `MVP_ASSERT(a_leak_before_done, est_done_i |-> 32'(leak_count_q) == NUM_CORES, clk_i, rst_ni)
  end
`endif

  // ==========================================================================
  // Cover points
  // ==========================================================================
`ifndef SYNTHESIS
  logic [NUM_CORES-1:0] cover_leak_zero;
  logic [NUM_CORES-1:0] cover_leak_saturated;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_cover
    assign cover_leak_zero[core]      = (leak_power_o[core] == '0);
    assign cover_leak_saturated[core] = (leak_power_o[core] == '1);
  end

  `MVP_COVER(c_leak_zero, pkg_valid_o && (cfg_q.l0 != '0) && (|cover_leak_zero), clk_i, rst_ni)
  `MVP_COVER(c_leak_saturated, pkg_valid_o && (|cover_leak_saturated), clk_i, rst_ni)
  `MVP_COVER(c_pkg_after_deadline, pkg_valid_o && (cycle_i > DrainDeadline), clk_i, rst_ni)
  `MVP_COVER(c_current_early, issue_current && (cycle_i < DrainDeadline) && CORE_RAIL_EN, clk_i,
             rst_ni)
`endif

endmodule
