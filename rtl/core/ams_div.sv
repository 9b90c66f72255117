// Radix-4 divider for div, divu, rem and remu, 18 cycles for every operand.
// EX (the start cycle) takes the magnitudes of both operands and three times
// the divisor. Sixteen restoring iterations then retire two quotient bits each
// by comparing the shifted partial remainder with one, two and three times the
// divisor. In the done cycle the quotient or remainder gets its sign back.
module ams_div
  import ams_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              en_i,
    input  logic              start_i,
    input  muldiv_op_e        op_i,
    input  logic       [31:0] a_i,
    input  logic       [31:0] b_i,
    input  logic              abort_i,
    output logic              busy_o,
    output logic              done_o,
    output logic       [31:0] result_o
);

  localparam int unsigned ITERATIONS = 16;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned WIDE_W = 34;

  typedef enum logic [1:0] {
    STATE_IDLE    = 2'd0,
    STATE_ITERATE = 2'd1,
    STATE_DONE    = 2'd2
  } state_e;

  state_e               state_q;
  state_e               state_d;
  logic   [COUNT_W-1:0] count_q;
  logic   [COUNT_W-1:0] count_d;
  logic                 load;
  logic                 step;

  // Operands held for the whole divide
  logic   [       31:0] divisor_q;
  logic   [ WIDE_W-1:0] divisor_triple_q;
  logic                 remainder_select_q;
  logic                 negate_quotient_q;
  logic                 negate_remainder_q;

  // Quotient shifts in at the bottom as the dividend leaves at the top
  logic   [       31:0] quotient_q;
  logic   [       31:0] quotient_d;
  logic   [       31:0] remainder_q;
  logic   [       31:0] remainder_d;

  // Setup in EX
  logic                 signed_op;
  logic                 a_negative;
  logic                 b_negative;
  logic   [       31:0] a_magnitude;
  logic   [       31:0] b_magnitude;
  logic   [       31:0] b_inverted;
  logic   [ WIDE_W-1:0] b_triple;

  assign signed_op = (op_i == MD_DIV) || (op_i == MD_REM);
  assign a_negative = signed_op && a_i[31];
  assign b_negative = signed_op && b_i[31];
  assign a_magnitude = a_negative ? (~a_i + 32'd1) : a_i;
  assign b_magnitude = b_negative ? (~b_i + 32'd1) : b_i;

  // Three times the magnitude in one carry-save add, straight from b, so EX
  // holds a single adder: 3 * (~b + 1) = ~b + 2 * ~b + 3.
  assign b_inverted = b_negative ? ~b_i : b_i;
  assign b_triple = {2'b00, b_inverted} + {1'b0, b_inverted, 1'b0} + {32'd0, b_negative, b_negative};

  // State
  assign load = start_i && !abort_i;
  assign step = state_q == STATE_ITERATE;

  always_comb begin
    state_d = state_q;
    count_d = count_q;
    if (abort_i) begin
      state_d = STATE_IDLE;
    end else if (start_i) begin
      state_d = STATE_ITERATE;
      count_d = '0;
    end else begin
      unique case (state_q)
        STATE_ITERATE: begin
          count_d = count_q + COUNT_W'(1);
          if (count_q == COUNT_W'(ITERATIONS - 1)) begin
            state_d = STATE_DONE;
          end
        end
        STATE_DONE: state_d = STATE_IDLE;
        default:    ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STATE_IDLE;
      count_q <= '0;
    end else if (en_i) begin
      state_q <= state_d;
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && load) begin
      divisor_q          <= b_magnitude;
      divisor_triple_q   <= b_triple;
      remainder_select_q <= (op_i == MD_REM) || (op_i == MD_REMU);
      // A zero divisor keeps the all-ones quotient unsigned
      negate_quotient_q  <= (a_negative != b_negative) && (b_i != '0);
      negate_remainder_q <= a_negative;
    end
  end

  // Iteration
  logic [WIDE_W-1:0] partial;
  logic [  WIDE_W:0] minus_single;
  logic [  WIDE_W:0] minus_double;
  logic [  WIDE_W:0] minus_triple;
  logic [       1:0] digit;
  logic [      31:0] partial_next;

  assign partial = {remainder_q, quotient_q[31:30]};

  // The top bit of each difference is its borrow, so it doubles as the compare
  assign minus_single = {1'b0, partial} - {3'b000, divisor_q};
  assign minus_double = {1'b0, partial} - {2'b00, divisor_q, 1'b0};
  assign minus_triple = {1'b0, partial} - {1'b0, divisor_triple_q};

  // With a zero divisor every digit is 3 and the remainder register ends up
  // holding the dividend magnitude, which the sign fix turns back into a.
  always_comb begin
    if (!minus_triple[WIDE_W]) begin
      digit = 2'd3;
      partial_next = minus_triple[31:0];
    end else if (!minus_double[WIDE_W]) begin
      digit = 2'd2;
      partial_next = minus_double[31:0];
    end else if (!minus_single[WIDE_W]) begin
      digit = 2'd1;
      partial_next = minus_single[31:0];
    end else begin
      digit = 2'd0;
      partial_next = partial[31:0];
    end
  end

  always_comb begin
    quotient_d  = quotient_q;
    remainder_d = remainder_q;
    if (load) begin
      quotient_d  = a_magnitude;
      remainder_d = '0;
    end else if (step) begin
      quotient_d  = {quotient_q[29:0], digit};
      remainder_d = partial_next[31:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && (load || step)) begin
      quotient_q  <= quotient_d;
      remainder_q <= remainder_d;
    end
  end

  // Sign fix in the done cycle
  logic [31:0] magnitude;
  logic        negate;

  assign magnitude = remainder_select_q ? remainder_q : quotient_q;
  assign negate = remainder_select_q ? negate_remainder_q : negate_quotient_q;

  assign result_o = negate ? (~magnitude + 32'd1) : magnitude;
  assign done_o = state_q == STATE_DONE;
  assign busy_o = state_q != STATE_IDLE;

endmodule
