// Iterative fdiv.s and fsqrt.s, done 17 cycles after the start for every operand.
// The start cycle only registers the operands. The first iteration cycle
// normalizes them and settles the special cases, the second forms three times
// the divisor, and 13 restoring radix-4 steps then produce a 26-bit quotient or
// root with an exact remainder. The last iteration cycle aligns the result for
// rounding, subnormal shift included, and the done cycle rounds and packs it.
module ams_fpu_divsqrt
  import ams_fpu_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              en_i,
    input  logic              start_i,
    input  logic              sqrt_i,
    input  fpu_rm_e           rm_i,
    input  logic       [31:0] a_i,
    input  logic       [31:0] b_i,
    input  logic              abort_i,
    output logic              busy_o,
    output logic              done_o,
    output logic       [31:0] result_o,
    output fpu_flags_t        flags_o
);

  localparam int unsigned ITERATIONS = 16;
  localparam int unsigned COUNT_W = 4;

  // Iteration cycles by count, with the digit steps from 2 to 14
  localparam logic [COUNT_W-1:0] STEP_UNPACK = 4'd0;
  localparam logic [COUNT_W-1:0] STEP_TRIPLE = 4'd1;
  localparam logic [COUNT_W-1:0] STEP_ALIGN = 4'd15;

  // Datapath widths. The 13 digits give a 26-bit quotient or root. The
  // partial remainder is 27 bits wide, and a square root step appends four
  // radicand bits below it.
  localparam int unsigned QUOTIENT_W = 26;
  localparam int unsigned REMAINDER_W = 27;
  localparam int unsigned PARTIAL_W = REMAINDER_W + 4;
  localparam int unsigned OPERAND_W = 28;
  localparam int unsigned TRIPLE_W = 27;
  localparam int unsigned EXPONENT_W = 10;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned ALIGN_W = 2 * SIG_W + 2;
  localparam logic signed [EXPONENT_W-1:0] BIAS = EXPONENT_W'(EXP_BIAS);
  localparam logic signed [EXPONENT_W-1:0] EXP_OVERFLOW = EXPONENT_W'(255);
  localparam logic [SHIFT_W-1:0] SHIFT_ALL = SHIFT_W'(SIG_W + 2);
  localparam logic [30:0] LARGEST_FINITE = 31'h7F7F_FFFF;

  typedef enum logic [1:0] {
    STATE_IDLE    = 2'd0,
    STATE_ITERATE = 2'd1,
    STATE_DONE    = 2'd2
  } state_e;

  typedef struct packed {
    logic signed [EXPONENT_W-1:0] exponent;
    logic [SIG_W-1:0]             significand;
  } unpacked_t;

  // Results that skip the iteration
  typedef struct packed {
    logic valid;
    logic nan;
    logic infinity;
    logic invalid;
    logic divide_by_zero;
  } special_t;

  // Leading one to the top in five fixed stages
  function automatic unpacked_t unpack(logic [EXP_W-1:0] exponent, logic [MAN_W-1:0] mantissa);
    unpacked_t               result;
    logic      [       31:0] shifted;
    logic      [SHIFT_W-1:0] zeros;
    shifted = {mantissa, 9'd0};
    zeros   = '0;
    if (shifted[31:16] == '0) begin
      shifted  = shifted << 16;
      zeros[4] = 1'b1;
    end
    if (shifted[31:24] == '0) begin
      shifted  = shifted << 8;
      zeros[3] = 1'b1;
    end
    if (shifted[31:28] == '0) begin
      shifted  = shifted << 4;
      zeros[2] = 1'b1;
    end
    if (shifted[31:30] == '0) begin
      shifted  = shifted << 2;
      zeros[1] = 1'b1;
    end
    if (!shifted[31]) begin
      shifted  = shifted << 1;
      zeros[0] = 1'b1;
    end
    if (exponent == '0) begin
      result.exponent    = -EXPONENT_W'(zeros);
      result.significand = shifted[31:32-SIG_W];
    end else begin
      result.exponent    = EXPONENT_W'(exponent);
      result.significand = {1'b1, mantissa};
    end
    return result;
  endfunction

  state_e                        state_q;
  state_e                        state_d;
  logic        [    COUNT_W-1:0] count_q;
  logic        [    COUNT_W-1:0] count_d;
  logic                          load;
  logic                          step;

  // Held from the start
  fp32_t                         a_q;
  fp32_t                         b_q;
  logic                          sqrt_q;
  fpu_rm_e                       rm_q;

  // Iteration registers
  logic        [  OPERAND_W-1:0] operand_q;
  logic        [   TRIPLE_W-1:0] triple_q;
  logic        [REMAINDER_W-1:0] remainder_q;
  logic        [ QUOTIENT_W-1:0] quotient_q;
  logic signed [ EXPONENT_W-1:0] exponent_q;
  logic                          sign_q;
  special_t                      special_q;
  logic                          overflow_q;
  logic                          tiny_q;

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
      a_q    <= a_i;
      b_q    <= b_i;
      sqrt_q <= sqrt_i;
      rm_q   <= rm_i;
    end
  end

  // Unpack and special cases
  fp_class_t                    a_class;
  fp_class_t                    b_class;
  unpacked_t                    a_unpacked;
  unpacked_t                    b_unpacked;
  special_t                     special;
  logic                         sign;
  logic signed [EXPONENT_W-1:0] quotient_exponent;
  logic signed [EXPONENT_W-1:0] root_exponent;

  assign a_class = classify(a_q);
  assign b_class = classify(b_q);
  assign a_unpacked = unpack(a_q.exponent, a_q.mantissa);
  assign b_unpacked = unpack(b_q.exponent, b_q.mantissa);

  always_comb begin
    special = '0;
    if (sqrt_q) begin
      if (is_nan(a_class) || (a_q.sign && !a_class.zero)) begin
        special.nan     = 1'b1;
        special.invalid = !is_nan(a_class) || a_class.signaling_nan;
      end else if (a_class.infinity) begin
        special.infinity = 1'b1;
      end
      special.valid = special.nan || special.infinity || a_class.zero;
    end else begin
      if (is_nan(a_class) || is_nan(b_class)) begin
        special.nan     = 1'b1;
        special.invalid = a_class.signaling_nan || b_class.signaling_nan;
      end else if ((a_class.infinity && b_class.infinity) || (a_class.zero && b_class.zero)) begin
        special.nan     = 1'b1;
        special.invalid = 1'b1;
      end else if (a_class.infinity || b_class.zero) begin
        special.infinity       = 1'b1;
        special.divide_by_zero = b_class.zero && !a_class.infinity;
      end
      special.valid = special.nan || special.infinity || a_class.zero || b_class.infinity;
    end
  end

  assign sign = sqrt_q ? a_q.sign : (a_q.sign ^ b_q.sign);
  assign quotient_exponent = a_unpacked.exponent - b_unpacked.exponent + BIAS;
  assign root_exponent = (a_unpacked.exponent + BIAS) >>> 1;

  // Digit step
  // A divide shifts the remainder by one digit. A square root step also brings
  // down the next four radicand bits from the top of the operand register.
  // The candidates are d * divisor, or for the root (4Q + d)^2 - 16Q^2, which
  // is 8Q + 1, 16Q + 4 and 24Q + 9. The triple register holds 3Q + 1 for the
  // root, so that 24Q + 9 needs no adder before the subtract.
  logic [  PARTIAL_W-1:0] partial;
  logic [  PARTIAL_W-1:0] candidate_single;
  logic [  PARTIAL_W-1:0] candidate_double;
  logic [  PARTIAL_W-1:0] candidate_triple;
  logic [    PARTIAL_W:0] minus_single;
  logic [    PARTIAL_W:0] minus_double;
  logic [    PARTIAL_W:0] minus_triple;
  logic [            1:0] digit;
  logic [REMAINDER_W-1:0] remainder_next;
  logic [   TRIPLE_W-1:0] root_triple_next;

  always_comb begin
    if (sqrt_q) begin
      partial          = {remainder_q, operand_q[OPERAND_W-1-:4]};
      candidate_single = PARTIAL_W'({quotient_q, 3'b001});
      candidate_double = PARTIAL_W'({quotient_q, 4'b0100});
      candidate_triple = PARTIAL_W'({triple_q, 3'b001});
    end else begin
      partial          = {2'b00, remainder_q, 2'b00};
      candidate_single = PARTIAL_W'(operand_q);
      candidate_double = PARTIAL_W'({operand_q, 1'b0});
      candidate_triple = PARTIAL_W'(triple_q);
    end
  end

  // The top bit of each difference is its borrow
  assign minus_single = {1'b0, partial} - {1'b0, candidate_single};
  assign minus_double = {1'b0, partial} - {1'b0, candidate_double};
  assign minus_triple = {1'b0, partial} - {1'b0, candidate_triple};

  always_comb begin
    if (!minus_triple[PARTIAL_W]) begin
      digit          = 2'd3;
      remainder_next = minus_triple[REMAINDER_W-1:0];
    end else if (!minus_double[PARTIAL_W]) begin
      digit          = 2'd2;
      remainder_next = minus_double[REMAINDER_W-1:0];
    end else if (!minus_single[PARTIAL_W]) begin
      digit          = 2'd1;
      remainder_next = minus_single[REMAINDER_W-1:0];
    end else begin
      digit          = 2'd0;
      remainder_next = partial[REMAINDER_W-1:0];
    end
  end

  // 3Q' + 1 = 4 (3Q + 1) + 3d - 3, with the increment and decrement formed
  // beside the subtracts
  logic [TRIPLE_W-3:0] triple_plus_one;
  logic [TRIPLE_W-3:0] triple_minus_one;

  assign triple_plus_one  = triple_q[TRIPLE_W-3:0] + 1'b1;
  assign triple_minus_one = triple_q[TRIPLE_W-3:0] - 1'b1;

  always_comb begin
    unique case (digit)
      2'd0:    root_triple_next = {triple_minus_one, 2'b01};
      2'd1:    root_triple_next = {triple_q[TRIPLE_W-3:0], 2'b00};
      2'd2:    root_triple_next = {triple_q[TRIPLE_W-3:0], 2'b11};
      default: root_triple_next = {triple_plus_one, 2'b10};
    endcase
  end

  // Alignment for rounding
  // The quotient lies in [1/2, 2) and the root in [1, 2). A result below the
  // normal range is shifted right by 1 - exponent and its lost bits join the
  // sticky bit. The tininess test rounds the unshifted value, since it counts
  // as tiny unless it rounds up to the smallest normal number.
  logic                         quotient_high;
  logic signed [EXPONENT_W-1:0] result_exponent;
  logic        [     SIG_W-1:0] normal_significand;
  logic                         normal_guard;
  logic                         normal_sticky;
  logic                         subnormal;
  logic signed [EXPONENT_W-1:0] shift_full;
  logic        [   SHIFT_W-1:0] shift;
  logic        [   ALIGN_W-1:0] aligned;
  logic        [QUOTIENT_W-1:0] quotient_aligned;
  logic                         rounds_to_normal;
  logic                         tiny;

  assign quotient_high = quotient_q[QUOTIENT_W-1];
  assign result_exponent = exponent_q - EXPONENT_W'(!quotient_high);
  assign normal_significand = quotient_high ? quotient_q[QUOTIENT_W-1-:SIG_W] : quotient_q[QUOTIENT_W-2-:SIG_W];
  assign normal_guard = quotient_high ? quotient_q[1] : quotient_q[0];
  assign normal_sticky = (quotient_high && quotient_q[0]) || (remainder_q != '0);

  assign subnormal = result_exponent <= 0;
  assign shift_full = EXPONENT_W'(1) - result_exponent;
  assign shift = !subnormal ? '0 : (shift_full > EXPONENT_W'(SHIFT_ALL)) ? SHIFT_ALL : shift_full[SHIFT_W-1:0];
  assign aligned = {normal_significand, normal_guard, {(SIG_W + 1) {1'b0}}} >> shift;
  assign quotient_aligned = {
    aligned[ALIGN_W-1-:SIG_W+1], (aligned[SIG_W:0] != '0) || normal_sticky
  };

  assign rounds_to_normal = (normal_significand == '1) && round_up(
      rm_q, sign_q, 1'b1, normal_guard, normal_sticky
  );
  assign tiny = (result_exponent < 0) || ((result_exponent == 0) && !rounds_to_normal);

  // Iteration registers by cycle
  always_ff @(posedge clk_i) begin
    if (en_i && step) begin
      unique case (count_q)
        STEP_UNPACK: begin
          special_q  <= special;
          sign_q     <= sign;
          quotient_q <= '0;
          if (sqrt_q) begin
            // An even exponent leaves the significand one place lower
            operand_q   <= a_unpacked.exponent[0] ? {1'b0, a_unpacked.significand, 3'b000} : {a_unpacked.significand, 4'b0000};
            remainder_q <= '0;
            triple_q <= TRIPLE_W'(1);
            exponent_q <= root_exponent;
          end else begin
            // The divisor is held doubled, so that the dividend starts below
            // it and every digit stays within 0 to 3
            operand_q   <= OPERAND_W'({b_unpacked.significand, 1'b0});
            remainder_q <= REMAINDER_W'(a_unpacked.significand);
            exponent_q  <= quotient_exponent;
          end
        end
        STEP_TRIPLE: begin
          if (!sqrt_q) begin
            triple_q <= TRIPLE_W'(operand_q) + TRIPLE_W'({operand_q, 1'b0});
          end
        end
        STEP_ALIGN: begin
          quotient_q <= quotient_aligned;
          exponent_q <= subnormal ? '0 : result_exponent;
          overflow_q <= result_exponent >= EXP_OVERFLOW;
          tiny_q     <= tiny;
        end
        default: begin
          quotient_q  <= {quotient_q[QUOTIENT_W-3:0], digit};
          remainder_q <= remainder_next;
          if (sqrt_q) begin
            operand_q <= {operand_q[OPERAND_W-5:0], 4'b0000};
            triple_q  <= root_triple_next;
          end
        end
      endcase
    end
  end

  // Round and pack in the done cycle
  logic        guard;
  logic        sticky;
  logic        inexact;
  logic [30:0] rounded;
  logic        overflow;
  logic        overflow_to_inf;
  logic [30:0] magnitude;

  assign guard = quotient_q[1];
  assign sticky = quotient_q[0];
  assign inexact = guard || sticky;
  assign rounded = {exponent_q[EXP_W-1:0], quotient_q[QUOTIENT_W-2:2]} + 31'(round_up(
      rm_q, sign_q, quotient_q[2], guard, sticky
  ));
  assign overflow = overflow_q || (rounded[30-:EXP_W] == EXP_MAX);

  always_comb begin
    unique case (rm_q)
      RM_RTZ:  overflow_to_inf = 1'b0;
      RM_RDN:  overflow_to_inf = sign_q;
      RM_RUP:  overflow_to_inf = !sign_q;
      default: overflow_to_inf = 1'b1;
    endcase
  end

  always_comb begin
    if (overflow) begin
      magnitude = overflow_to_inf ? {EXP_MAX, {MAN_W{1'b0}}} : LARGEST_FINITE;
    end else begin
      magnitude = rounded;
    end
  end

  always_comb begin
    flags_o = '0;
    if (special_q.nan) begin
      result_o   = CANONICAL_NAN;
      flags_o.nv = special_q.invalid;
    end else if (special_q.valid) begin
      result_o   = {sign_q, special_q.infinity ? EXP_MAX : '0, {MAN_W{1'b0}}};
      flags_o.dz = special_q.divide_by_zero;
    end else begin
      result_o   = {sign_q, magnitude};
      flags_o.of = overflow;
      flags_o.uf = tiny_q && inexact;
      flags_o.nx = inexact || overflow;
    end
  end

  assign done_o = state_q == STATE_DONE;
  assign busy_o = state_q != STATE_IDLE;

endmodule
