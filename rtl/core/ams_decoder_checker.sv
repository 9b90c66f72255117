// Decoder output invariants
module ams_decoder_checker
  import ams_pkg::*;
(
    input logic     [31:0] instr_i,
    input decoded_t        decoded_o
);

  always_comb begin
    if (decoded_o.cls == CLASS_ILLEGAL) begin
      assert final (!decoded_o.rs1_en && !decoded_o.rs2_en && !decoded_o.rd_en &&
                    !decoded_o.csr_write)
      else $error("illegal %08h with an enable set", instr_i);
    end
    assert final (decoded_o.rd_en == (decoded_o.rd != '0))
    else $error("rd_en disagrees with rd for %08h", instr_i);
    assert final (decoded_o.compressed == (instr_i[1:0] != 2'b11))
    else $error("length of %08h misread", instr_i);
  end

endmodule

bind ams_decoder ams_decoder_checker u_decoder_checker (
    .instr_i  (instr_i),
    .decoded_o(decoded_o)
);
