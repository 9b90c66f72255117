// Normalization and rounding of the sum. The magnitude is shifted left by
// the amount chosen in MEM, which stops at exponent 1 for a subnormal result,
// and rounded at bit 52 of the window. The rounding increment is added to
// the packed exponent and mantissa, so a carry out of the mantissa raises
// the exponent by itself. Tininess is judged after rounding as if the
// exponent were unbounded, which for a value just under 2^-126 means
// rounding once more at 24 bits one place further down.
module ams_fpu_round
  import ams_fpu_pkg::*;
(
    input logic [FMA_WINDOW_W-1:0] magnitude_i,
    input logic sticky_i,
    input logic [FMA_SHIFT_W-1:0] shift_i,
    input logic [EXP_W-1:0] exponent_i,  // 0 for a subnormal result
    input logic overflow_i,  // exponent beyond the range before rounding
    input logic exponent_zero_i,  // unbounded biased exponent of exactly 0
    input logic sign_i,
    input fpu_rm_e rm_i,
    output logic [31:0] result_o,
    output logic overflow_o,
    output logic underflow_o,
    output logic inexact_o
);

  localparam int unsigned LSB = FMA_WINDOW_W - SIG_W;  // bit 52
  localparam logic [30:0] LARGEST_FINITE = {8'hFE, {MAN_W{1'b1}}};
  localparam logic [30:0] INFINITY = {EXP_MAX, {MAN_W{1'b0}}};

  logic [FMA_WINDOW_W-1:0] normalized;
  logic                    guard;
  logic                    sticky;
  logic                    increment;
  logic [            30:0] rounded;
  logic                    overflow;
  logic                    wide_sticky;
  logic                    wide_increment;
  logic                    tiny;
  logic                    overflow_to_infinity;

  // Normalize
  assign normalized = magnitude_i << shift_i;

  // Round
  assign guard = normalized[LSB-1];
  assign sticky = |normalized[LSB-2:0] || sticky_i;
  assign increment = round_up(rm_i, sign_i, normalized[LSB], guard, sticky);
  assign rounded = {exponent_i, normalized[FMA_WINDOW_W-2:LSB]} + 31'(increment);

  // Overflow
  assign overflow = overflow_i || (rounded[30:MAN_W] == EXP_MAX);
  assign overflow_to_infinity = (rm_i == RM_RNE) || (rm_i == RM_RMM) ||
      (rm_i == RM_RUP && !sign_i) || (rm_i == RM_RDN && sign_i);

  // Tininess after rounding
  assign wide_sticky = |normalized[LSB-3:0] || sticky_i;
  assign wide_increment = round_up(rm_i, sign_i, normalized[LSB-1], normalized[LSB-2], wide_sticky);
  assign tiny = !overflow_i && (exponent_i == '0) &&
      !(exponent_zero_i && (&normalized[FMA_WINDOW_W-2:LSB-1]) && wide_increment);

  // Pack
  always_comb begin
    if (overflow) begin
      result_o = {sign_i, overflow_to_infinity ? INFINITY : LARGEST_FINITE};
    end else begin
      result_o = {sign_i, rounded};
    end
  end

  assign overflow_o  = overflow;
  assign inexact_o   = guard || sticky || overflow;
  assign underflow_o = tiny && (guard || sticky);

endmodule
