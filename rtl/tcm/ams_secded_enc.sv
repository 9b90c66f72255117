// SECDED encoder, word layout {check, data}
module ams_secded_enc
  import ams_secded_pkg::*;
(
    input  logic [SECDED_DATA_W-1:0] data_i,
    output logic [SECDED_WORD_W-1:0] word_o
);

  logic [SECDED_CHECK_W-1:0] check;

  always_comb begin
    for (int unsigned j = 0; j < SECDED_CHECK_W; j++) begin
      check[j] = ^(data_i & SECDED_ROW_MASK[j]);
    end
  end

  assign word_o = {check, data_i};

endmodule
