// SECDED syndrome: recomputed check bits XOR stored check bits
module ams_secded_syndrome
  import ams_secded_pkg::*;
(
    input  logic [ SECDED_WORD_W-1:0] word_i,
    output logic [SECDED_CHECK_W-1:0] syndrome_o
);

  logic [ SECDED_DATA_W-1:0] data;
  logic [SECDED_CHECK_W-1:0] check_stored;

  assign data         = word_i[SECDED_DATA_W-1:0];
  assign check_stored = word_i[SECDED_WORD_W-1:SECDED_DATA_W];

  always_comb begin
    for (int unsigned j = 0; j < SECDED_CHECK_W; j++) begin
      syndrome_o[j] = (^(data & SECDED_ROW_MASK[j])) ^ check_stored[j];
    end
  end

endmodule
