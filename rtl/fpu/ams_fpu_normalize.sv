// Moves the leading one of a significand to its top bit and lowers the
// exponent to match, so a subnormal multiplicand gives a product with its
// leading one in the top two bits. A zero significand stays zero.
module ams_fpu_normalize
  import ams_fpu_pkg::*;
(
    input  logic signed [FMA_EXP_W-1:0] exponent_i,
    input  logic        [    SIG_W-1:0] significand_i,
    output logic signed [FMA_EXP_W-1:0] exponent_o,
    output logic        [    SIG_W-1:0] significand_o
);

  localparam int unsigned COUNT_W = $clog2(SIG_W + 1);

  logic [COUNT_W-1:0] leading_zeros;

  ams_fpu_lzc #(
      .WIDTH(SIG_W)
  ) u_lzc (
      .value_i(significand_i),
      .count_o(leading_zeros)
  );

  assign significand_o = significand_i << leading_zeros;
  assign exponent_o = exponent_i - FMA_EXP_W'(leading_zeros);

endmodule
