// Results that the datapath does not compute: NaN and infinity operands and
// invalid operations of x * y + z, decided in EX from the operand classes.
// It also gives the sign of an exactly zero sum, which follows the operand
// signs and the rounding mode instead of the sum.
module ams_fpu_special
  import ams_fpu_pkg::*;
(
    input  fp_class_t        multiplicand_class_i,
    input  fp_class_t        multiplier_class_i,
    input  fp_class_t        addend_class_i,
    input  logic             addend_present_i,
    input  logic             product_sign_i,
    input  logic             addend_sign_i,
    input  fpu_rm_e          rm_i,
    output logic             special_o,
    output logic      [31:0] result_o,
    output logic             invalid_o,
    output logic             zero_sign_o
);

  localparam logic [30:0] INFINITY = {EXP_MAX, {MAN_W{1'b0}}};

  logic any_nan;
  logic any_signaling;
  logic zero_times_infinity;
  logic product_infinite;
  logic addend_infinite;
  logic infinity_difference;

  assign any_nan = is_nan(
      multiplicand_class_i
  ) || is_nan(
      multiplier_class_i
  ) || (addend_present_i && is_nan(
      addend_class_i
  ));
  assign any_signaling = multiplicand_class_i.signaling_nan || multiplier_class_i.signaling_nan ||
      (addend_present_i && addend_class_i.signaling_nan);

  assign zero_times_infinity = (multiplicand_class_i.zero && multiplier_class_i.infinity) ||
      (multiplicand_class_i.infinity && multiplier_class_i.zero);
  assign product_infinite = multiplicand_class_i.infinity || multiplier_class_i.infinity;
  assign addend_infinite = addend_present_i && addend_class_i.infinity;
  assign infinity_difference = product_infinite && addend_infinite &&
      (product_sign_i != addend_sign_i);

  // An invalid product raises NV even beside a quiet NaN addend
  assign invalid_o = any_signaling || zero_times_infinity || (!any_nan && infinity_difference);
  assign special_o = any_nan || product_infinite || addend_infinite;

  always_comb begin
    if (any_nan || invalid_o) begin
      result_o = CANONICAL_NAN;
    end else if (product_infinite) begin
      result_o = {product_sign_i, INFINITY};
    end else begin
      result_o = {addend_sign_i, INFINITY};
    end
  end

  // x + (-x) is +0, or -0 when rounding down. A product without an addend
  // keeps its own sign.
  always_comb begin
    if (!addend_present_i || (product_sign_i == addend_sign_i)) begin
      zero_sign_o = product_sign_i;
    end else begin
      zero_sign_o = rm_i == RM_RDN;
    end
  end

endmodule
