// RVC expansion for the decoder.
// A 16-bit instruction is rewritten as the 32-bit instruction it stands for,
// so the decoder needs only one set of field and class tables. Reserved and
// unsupported compressed encodings raise illegal_o and expand to zero.
module ams_rvc_expand (
    input  logic [15:0] instr_i,
    output logic [31:0] instr_o,
    output logic        illegal_o
);

  // Major opcodes of the expanded forms
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;

  localparam logic [31:0] INSTR_EBREAK = 32'h0010_0073;

  localparam logic [4:0] REG_ZERO = 5'd0;
  localparam logic [4:0] REG_RA = 5'd1;
  localparam logic [4:0] REG_SP = 5'd2;

  localparam logic [1:0] QUADRANT_0 = 2'b00;
  localparam logic [1:0] QUADRANT_1 = 2'b01;
  localparam logic [1:0] QUADRANT_2 = 2'b10;

  // Base encodings
  function automatic logic [31:0] encode_i(logic [11:0] imm, logic [4:0] rs1, logic [2:0] funct3,
                                           logic [4:0] rd, logic [6:0] opcode);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] encode_r(logic [6:0] funct7, logic [4:0] rs2, logic [4:0] rs1,
                                           logic [2:0] funct3, logic [4:0] rd, logic [6:0] opcode);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] encode_s(logic [11:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                           logic [2:0] funct3);
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], OPC_STORE};
  endfunction

  function automatic logic [31:0] encode_b(logic [12:1] imm, logic [4:0] rs1, logic [2:0] funct3);
    return {imm[12], imm[10:5], REG_ZERO, rs1, funct3, imm[4:1], imm[11], OPC_BRANCH};
  endfunction

  function automatic logic [31:0] encode_j(logic [20:1] imm, logic [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, OPC_JAL};
  endfunction

  // Fields
  logic [ 2:0] funct3;
  logic [ 4:0] rd_full;
  logic [ 4:0] rs2_full;
  logic [ 4:0] rd_prime;
  logic [ 4:0] rs1_prime;
  logic [ 4:0] rs2_prime;
  logic [11:0] imm_ci;
  logic [11:0] imm_addi4spn;
  logic [11:0] imm_lw;
  logic [11:0] imm_lwsp;
  logic [11:0] imm_swsp;
  logic [11:0] imm_addi16sp;
  logic [19:0] imm_lui;
  logic [20:1] imm_jump;
  logic [12:1] imm_branch;
  logic [ 4:0] shamt;

  assign funct3 = instr_i[15:13];
  assign rd_full = instr_i[11:7];
  assign rs2_full = instr_i[6:2];
  assign rd_prime = {2'b01, instr_i[4:2]};
  assign rs1_prime = {2'b01, instr_i[9:7]};
  assign rs2_prime = {2'b01, instr_i[4:2]};
  assign shamt = instr_i[6:2];

  assign imm_ci = {{7{instr_i[12]}}, instr_i[6:2]};
  assign imm_addi4spn = {2'b00, instr_i[10:7], instr_i[12:11], instr_i[5], instr_i[6], 2'b00};
  assign imm_lw = {5'd0, instr_i[5], instr_i[12:10], instr_i[6], 2'b00};
  assign imm_lwsp = {4'd0, instr_i[3:2], instr_i[12], instr_i[6:4], 2'b00};
  assign imm_swsp = {4'd0, instr_i[8:7], instr_i[12:9], 2'b00};
  assign imm_addi16sp = {{3{instr_i[12]}}, instr_i[4:3], instr_i[5], instr_i[2], instr_i[6], 4'd0};
  assign imm_lui = {{15{instr_i[12]}}, instr_i[6:2]};
  assign imm_jump = {
    {10{instr_i[12]}},
    instr_i[8],
    instr_i[10:9],
    instr_i[6],
    instr_i[7],
    instr_i[2],
    instr_i[11],
    instr_i[5:3]
  };
  assign imm_branch = {{5{instr_i[12]}}, instr_i[6:5], instr_i[2], instr_i[11:10], instr_i[4:3]};

  always_comb begin
    instr_o   = '0;
    illegal_o = 1'b0;

    unique case (instr_i[1:0])
      QUADRANT_0: begin
        unique case (funct3)
          // c.addi4spn, zero immediate reserved
          3'b000: begin
            instr_o   = encode_i(imm_addi4spn, REG_SP, 3'b000, rd_prime, OPC_OP_IMM);
            illegal_o = instr_i[12:5] == '0;
          end
          3'b010:  instr_o = encode_i(imm_lw, rs1_prime, 3'b010, rd_prime, OPC_LOAD);
          3'b110:  instr_o = encode_s(imm_lw, rs2_prime, rs1_prime, 3'b010);
          default: illegal_o = 1'b1;
        endcase
      end

      QUADRANT_1: begin
        unique case (funct3)
          3'b000:  instr_o = encode_i(imm_ci, rd_full, 3'b000, rd_full, OPC_OP_IMM);
          3'b001:  instr_o = encode_j(imm_jump, REG_RA);
          3'b010:  instr_o = encode_i(imm_ci, REG_ZERO, 3'b000, rd_full, OPC_OP_IMM);
          3'b011: begin
            if (rd_full == REG_SP) begin
              instr_o = encode_i(imm_addi16sp, REG_SP, 3'b000, REG_SP, OPC_OP_IMM);
            end else begin
              instr_o = {imm_lui, rd_full, OPC_LUI};
            end
            illegal_o = {instr_i[12], instr_i[6:2]} == '0;
          end
          3'b100: begin
            unique case (instr_i[11:10])
              2'b00: begin
                instr_o   = encode_r(7'b0000000, shamt, rs1_prime, 3'b101, rs1_prime, OPC_OP_IMM);
                illegal_o = instr_i[12];
              end
              2'b01: begin
                instr_o   = encode_r(7'b0100000, shamt, rs1_prime, 3'b101, rs1_prime, OPC_OP_IMM);
                illegal_o = instr_i[12];
              end
              2'b10: instr_o = encode_i(imm_ci, rs1_prime, 3'b111, rs1_prime, OPC_OP_IMM);
              default: begin
                unique case (instr_i[6:5])
                  2'b00:
                  instr_o = encode_r(7'b0100000, rs2_prime, rs1_prime, 3'b000, rs1_prime, OPC_OP);
                  2'b01:
                  instr_o = encode_r(7'b0000000, rs2_prime, rs1_prime, 3'b100, rs1_prime, OPC_OP);
                  2'b10:
                  instr_o = encode_r(7'b0000000, rs2_prime, rs1_prime, 3'b110, rs1_prime, OPC_OP);
                  default:
                  instr_o = encode_r(7'b0000000, rs2_prime, rs1_prime, 3'b111, rs1_prime, OPC_OP);
                endcase
                // c.subw, c.addw and the rest of this group are not RV32
                illegal_o = instr_i[12];
              end
            endcase
          end
          3'b101:  instr_o = encode_j(imm_jump, REG_ZERO);
          3'b110:  instr_o = encode_b(imm_branch, rs1_prime, 3'b000);
          default: instr_o = encode_b(imm_branch, rs1_prime, 3'b001);
        endcase
      end

      QUADRANT_2: begin
        unique case (funct3)
          3'b000: begin
            instr_o   = encode_r(7'b0000000, shamt, rd_full, 3'b001, rd_full, OPC_OP_IMM);
            illegal_o = instr_i[12];
          end
          3'b010: begin
            instr_o   = encode_i(imm_lwsp, REG_SP, 3'b010, rd_full, OPC_LOAD);
            illegal_o = rd_full == REG_ZERO;
          end
          3'b100: begin
            if (!instr_i[12]) begin
              if (rs2_full == REG_ZERO) begin
                instr_o   = encode_i(12'd0, rd_full, 3'b000, REG_ZERO, OPC_JALR);
                illegal_o = rd_full == REG_ZERO;
              end else begin
                instr_o = encode_r(7'b0000000, rs2_full, REG_ZERO, 3'b000, rd_full, OPC_OP);
              end
            end else begin
              if (rs2_full == REG_ZERO) begin
                if (rd_full == REG_ZERO) begin
                  instr_o = INSTR_EBREAK;
                end else begin
                  instr_o = encode_i(12'd0, rd_full, 3'b000, REG_RA, OPC_JALR);
                end
              end else begin
                instr_o = encode_r(7'b0000000, rs2_full, rd_full, 3'b000, rd_full, OPC_OP);
              end
            end
          end
          3'b110:  instr_o = encode_s(imm_swsp, rs2_full, REG_SP, 3'b010);
          default: illegal_o = 1'b1;
        endcase
      end

      // 32-bit forms do not come here
      default: illegal_o = 1'b1;
    endcase

    if (illegal_o) begin
      instr_o = '0;
    end
  end

endmodule
