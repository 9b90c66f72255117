// Splits a binary32 operand into sign, exponent and significand with its
// hidden bit. A subnormal takes exponent 1 and a leading zero, so every
// finite operand has the value sig * 2^(exponent - 150).
module ams_fpu_unpack
  import ams_fpu_pkg::*;
(
    input  logic        [         31:0] value_i,
    output logic                        sign_o,
    output logic signed [FMA_EXP_W-1:0] exponent_o,
    output logic        [    SIG_W-1:0] significand_o,
    output fp_class_t                   class_o
);

  fp32_t     value;
  fp_class_t value_class;

  assign value = value_i;
  assign value_class = classify(value);

  assign sign_o = value.sign;
  assign exponent_o = value_class.zero || value_class.subnormal ?
      FMA_EXP_W'(1) : FMA_EXP_W'(value.exponent);
  assign significand_o = {value.exponent != '0, value.mantissa};
  assign class_o = value_class;

endmodule
