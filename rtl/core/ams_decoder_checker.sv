// Decoder output invariants
module ams_decoder_checker
  import ams_pkg::*;
  import ams_fpu_pkg::*;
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

    // Float fields
    assert final (decoded_o.rs3_en == ((decoded_o.cls == CLASS_FPU) &&
                  (decoded_o.fpu_op inside {FPU_MADD, FPU_MSUB, FPU_NMSUB, FPU_NMADD})))
    else $error("rs3 enable of %08h does not match a multiply-add", instr_i);
    assert final (decoded_o.rs3_en || (decoded_o.rs3 == '0))
    else $error("rs3 set without its enable for %08h", instr_i);
    assert final ((decoded_o.cls == CLASS_FPU_ITER) ==
                  ((decoded_o.cls inside {CLASS_FPU, CLASS_FPU_ITER}) &&
                   (decoded_o.fpu_op inside {FPU_DIV, FPU_SQRT})))
    else $error("fdiv.s or fsqrt.s of %08h in the wrong class", instr_i);
    if (!(decoded_o.cls inside {CLASS_FPU, CLASS_FPU_ITER})) begin
      assert final ((decoded_o.fpu_op == FPU_ADD) && (decoded_o.fpu_rm == RM_RNE))
      else $error("float fields set for %08h, which is no float op", instr_i);
    end
  end

endmodule

bind ams_decoder ams_decoder_checker u_decoder_checker (
    .instr_i  (instr_i),
    .decoded_o(decoded_o)
);
