// Significand product in carry-save form. The 24-bit multiplier is recoded in
// radix-4 Booth digits, giving 13 partial products, and a tree of 3:2
// compressors reduces them with one constant row to two rows. The rows are as
// wide as the sum window, and their sum modulo 2^FMA_SUM_W is the exact
// product, so the adder can take them together with a negated addend.
module ams_fpu_mul_tree
  import ams_fpu_pkg::*;
(
    input  logic [    SIG_W-1:0] multiplicand_i,
    input  logic [    SIG_W-1:0] multiplier_i,
    output logic [FMA_SUM_W-1:0] sum_o,
    output logic [FMA_SUM_W-1:0] carry_o
);

  localparam int unsigned DIGITS = 13;
  localparam int unsigned PARTIAL_W = SIG_W + 1;  // up to twice the multiplicand
  localparam int unsigned ROWS = DIGITS + 1;

  // Each partial product p is taken as ~s * 2^25 + (m ^ s) + s - 2^25 with its
  // sign s, so the sign extension of all of them folds into one constant row.
  localparam logic [FMA_SUM_W-1:0] SIGN_CONSTANT = -(FMA_SUM_W'(25'h155_5555) << PARTIAL_W);

  typedef struct packed {
    logic [FMA_SUM_W-1:0] sum;
    logic [FMA_SUM_W-1:0] carry;
  } carry_save_t;

  function automatic carry_save_t compress(logic [FMA_SUM_W-1:0] x, logic [FMA_SUM_W-1:0] y,
                                           logic [FMA_SUM_W-1:0] z);
    carry_save_t out;
    out.sum = x ^ y ^ z;
    out.carry = {
      (x[FMA_SUM_W-2:0] & y[FMA_SUM_W-2:0]) | (x[FMA_SUM_W-2:0] & z[FMA_SUM_W-2:0]) |
                 (y[FMA_SUM_W-2:0] & z[FMA_SUM_W-2:0]),
      1'b0
    };
    return out;
  endfunction

  logic [SIG_W+1:0] multiplier_ext;
  logic [DIGITS-1:0] negative;
  logic [ROWS-1:0][FMA_SUM_W-1:0] rows;

  assign multiplier_ext = {2'b00, multiplier_i};

  // Booth digits and partial products
  for (genvar digit = 0; digit < DIGITS; digit++) begin : g_digit
    logic [2:0] group;
    logic one;
    logic two;
    logic [PARTIAL_W-1:0] magnitude;
    logic [PARTIAL_W:0] partial;

    if (digit == 0) begin : g_first
      assign group = {multiplier_ext[1:0], 1'b0};
    end else begin : g_next
      assign group = multiplier_ext[2*digit+1:2*digit-1];
    end

    assign one = group[1] ^ group[0];
    assign two = (group == 3'b011) || (group == 3'b100);
    assign negative[digit] = group[2] && !(group[1] && group[0]);

    assign magnitude = one ? {1'b0, multiplicand_i} : two ? {multiplicand_i, 1'b0} : '0;
    assign partial = {!negative[digit], magnitude ^ {PARTIAL_W{negative[digit]}}};
    assign rows[digit] = FMA_SUM_W'(partial) << (2 * digit);
  end

  // Constant row with the +1 of every negative digit in its free low bits
  always_comb begin
    rows[DIGITS] = SIGN_CONSTANT;
    for (int digit = 0; digit < DIGITS; digit++) begin
      rows[DIGITS][2*digit] = negative[digit];
    end
  end

  // Reduction 14, 10, 7, 5, 4, 3, 2
  carry_save_t [3:0] level1;
  carry_save_t [2:0] level2;
  carry_save_t [1:0] level3;
  carry_save_t       level4;
  carry_save_t       level5;
  carry_save_t       level6;

  for (genvar group = 0; group < 4; group++) begin : g_level1
    assign level1[group] = compress(rows[3*group], rows[3*group+1], rows[3*group+2]);
  end

  assign level2[0] = compress(level1[0].sum, level1[0].carry, level1[1].sum);
  assign level2[1] = compress(level1[1].carry, level1[2].sum, level1[2].carry);
  assign level2[2] = compress(level1[3].sum, level1[3].carry, rows[12]);

  assign level3[0] = compress(level2[0].sum, level2[0].carry, level2[1].sum);
  assign level3[1] = compress(level2[1].carry, level2[2].sum, level2[2].carry);

  assign level4 = compress(level3[0].sum, level3[0].carry, level3[1].sum);
  assign level5 = compress(level4.sum, level4.carry, level3[1].carry);
  assign level6 = compress(level5.sum, level5.carry, rows[13]);

  assign sum_o = level6.sum;
  assign carry_o = level6.carry;

endmodule
