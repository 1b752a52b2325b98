// ============================================================================
// tb_dvfs_responder.sv : four-phase regulator or clock-generator model
// ============================================================================

// The plant is never reset. A request withdrawn by a reset of the sequencer is
// still carried out and acknowledged late, as real hardware would. The value
// moves at the worst moment for the sequencer: a change in the EARLY_UP
// direction takes effect as soon as the request is seen, the other direction
// only with the acknowledge. The random state and the sampled handshake
// use blocking assignments in the clocked process.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off BLKSEQ */
module tb_dvfs_responder #(
    parameter int unsigned WIDTH    = 8,
    parameter bit          EARLY_UP = 1'b0,
    parameter int unsigned POWER_ON = 0
) (
    input  logic                    clk_i,
    input  logic                    dut_rst_ni,
    input  logic                    req_i,
    input  logic        [WIDTH-1:0] code_i,
    input  logic                    hang_i,
    input  int unsigned             lat_min_i,
    input  int unsigned             lat_max_i,
    input  int unsigned             drop_max_i,
    input  logic        [     31:0] seed_i,
    output logic                    ack_o,
    output logic        [WIDTH-1:0] value_o,
    output int unsigned             errors_o
);

  typedef enum logic [1:0] {
    StateIdle,
    StateBusy,
    StateDone
  } state_e;

  state_e                  state;
  logic        [WIDTH-1:0] latched;
  int unsigned             countdown;
  int unsigned             drop_countdown;
  logic        [     31:0] rng;
  logic                    seeded;
  logic                    withdrawn;
  logic                    last_req;
  logic                    last_ack;
  int unsigned             done_cycles;

  function automatic logic [31:0] next_random(input logic [31:0] state_value);
    logic [31:0] value;
    value = state_value ^ (state_value << 13);
    value = value ^ (value >> 17);
    value = value ^ (value << 5);
    return value;
  endfunction

  initial begin
    state          = StateIdle;
    latched        = '0;
    countdown      = 0;
    drop_countdown = 0;
    rng            = 32'h1;
    seeded         = 1'b0;
    withdrawn      = 1'b0;
    last_req       = 1'b0;
    last_ack       = 1'b0;
    done_cycles    = 0;
    ack_o          = 1'b0;
    value_o        = WIDTH'(POWER_ON);
    errors_o       = 0;
  end

  always @(posedge clk_i) begin
    if (!seeded) begin
      rng    = (seed_i == '0) ? 32'h1 : seed_i;
      seeded = 1'b1;
    end

    // A request may not rise while the previous acknowledge is still high
    if (dut_rst_ni && req_i && !last_req && last_ack) begin
      $display("%m: request rose while the acknowledge was high at %0t", $time);
      errors_o <= errors_o + 1;
    end

    case (state)
      StateIdle: begin
        if (req_i && dut_rst_ni) begin
          latched   <= code_i;
          withdrawn <= 1'b0;
          rng = next_random(rng);
          if (lat_max_i > lat_min_i) begin
            countdown <= lat_min_i + (rng % (lat_max_i - lat_min_i + 1));
          end else begin
            countdown <= lat_min_i;
          end
          if (EARLY_UP ? (code_i > value_o) : (code_i < value_o)) begin
            value_o <= code_i;
          end
          state <= StateBusy;
        end
      end

      StateBusy: begin
        if (!dut_rst_ni) begin
          withdrawn <= 1'b1;
        end else if (!withdrawn && (!req_i || (code_i != latched))) begin
          $display("%m: request withdrawn or changed before its acknowledge at %0t", $time);
          errors_o  <= errors_o + 1;
          withdrawn <= 1'b1;
        end
        if (!hang_i) begin
          if (countdown == 0) begin
            value_o <= latched;
            ack_o   <= 1'b1;
            rng = next_random(rng);
            drop_countdown <= rng % (drop_max_i + 1);
            done_cycles    <= 0;
            state          <= StateDone;
          end else begin
            countdown <= countdown - 1;
          end
        end
      end

      default: begin
        if (!req_i) begin
          if (drop_countdown == 0) begin
            ack_o <= 1'b0;
            state <= StateIdle;
          end else begin
            drop_countdown <= drop_countdown - 1;
          end
        end else begin
          done_cycles <= done_cycles + 1;
          if (dut_rst_ni && (done_cycles >= 1)) begin
            $display("%m: request still high after its acknowledge at %0t", $time);
            errors_o <= errors_o + 1;
          end
        end
      end
    endcase

    last_req = req_i;
    last_ack = ack_o;
  end

endmodule
