// Sum of the product rows and the aligned addend. A 3:2 row merges the three
// inputs and two adders give the sum with and without the carry in, so a
// negative difference is turned into its magnitude by inversion alone
// (-(x + 1) = ~x). The leading zeros of the magnitude are counted exactly
// behind the adder.
module ams_fpu_add
  import ams_fpu_pkg::*;
(
    input  logic [   FMA_SUM_W-1:0] product_sum_i,
    input  logic [   FMA_SUM_W-1:0] product_carry_i,
    input  logic [   FMA_SUM_W-1:0] addend_i,
    input  logic                    carry_in_i,
    output logic [FMA_WINDOW_W-1:0] magnitude_o,
    output logic                    negative_o,
    output logic [ FMA_SHIFT_W-1:0] leading_zeros_o
);

  logic [FMA_SUM_W-1:0] row_sum;
  logic [FMA_SUM_W-1:0] row_carry;
  logic [FMA_SUM_W-1:0] sum_plain;
  logic [FMA_SUM_W-1:0] sum_plus_one;
  logic [FMA_SUM_W-1:0] sum;

  // 3:2 row
  assign row_sum = product_sum_i ^ product_carry_i ^ addend_i;
  assign row_carry = {
    (product_sum_i[FMA_SUM_W-2:0] & product_carry_i[FMA_SUM_W-2:0]) |
    (product_sum_i[FMA_SUM_W-2:0] & addend_i[FMA_SUM_W-2:0]) |
    (product_carry_i[FMA_SUM_W-2:0] & addend_i[FMA_SUM_W-2:0]),
    1'b0
  };

  // Wide adders
  assign sum_plain = row_sum + row_carry;
  assign sum_plus_one = row_sum + row_carry + FMA_SUM_W'(1);
  assign sum = carry_in_i ? sum_plus_one : sum_plain;

  // A negative sum only comes from a subtraction, which always has the carry in
  assign negative_o = sum[FMA_SUM_W-1];
  assign magnitude_o = negative_o ? ~sum_plain[FMA_WINDOW_W-1:0] : sum[FMA_WINDOW_W-1:0];

  ams_fpu_lzc #(
      .WIDTH(FMA_WINDOW_W)
  ) u_lzc (
      .value_i(magnitude_o),
      .count_o(leading_zeros_o)
  );

endmodule
