// Cover points of the decoder. The decoder has no clock, so its points are
// immediate covers and count evaluations rather than cycles. The compressed
// forms are named here from the encoding tables of the ISA, independently of
// the expander.
module ams_decoder_cover (
    input logic [31:0] instr_i
);
  typedef enum logic [5:0] {
    C_NONE,
    C_ADDI4SPN,
    C_LW,
    C_SW,
    C_NOP,
    C_ADDI,
    C_JAL,
    C_LI,
    C_ADDI16SP,
    C_LUI,
    C_SRLI,
    C_SRAI,
    C_ANDI,
    C_SUB,
    C_XOR,
    C_OR,
    C_AND,
    C_J,
    C_BEQZ,
    C_BNEZ,
    C_SLLI,
    C_LWSP,
    C_JR,
    C_MV,
    C_EBREAK,
    C_JALR,
    C_ADD,
    C_SWSP,
    C_RESERVED_ADDI4SPN_ZERO_IMMEDIATE,
    C_RESERVED_Q0_FUNCT3_1,
    C_RESERVED_Q0_FUNCT3_3,
    C_RESERVED_Q0_FUNCT3_4,
    C_RESERVED_Q0_FUNCT3_5,
    C_RESERVED_Q0_FUNCT3_7,
    C_RESERVED_ADDI16SP_ZERO_IMMEDIATE,
    C_RESERVED_LUI_ZERO_IMMEDIATE,
    C_RESERVED_Q1_SUBW_ADDW,
    C_RESERVED_Q2_FUNCT3_1,
    C_RESERVED_Q2_FUNCT3_3,
    C_RESERVED_Q2_FUNCT3_5,
    C_RESERVED_Q2_FUNCT3_7,
    C_RESERVED_LWSP_RD_ZERO,
    C_RESERVED_JR_RS1_ZERO,
    C_SHIFT_SRLI_SHAMT5,
    C_SHIFT_SRAI_SHAMT5,
    C_SHIFT_SLLI_SHAMT5
  } compressed_form_e;

  // Form of a compressed instruction
  function automatic compressed_form_e compressed_form(logic [15:0] instr);
    logic [2:0] funct3;
    logic [4:0] rd;
    logic [4:0] rs2;
    logic       bit12;
    funct3 = instr[15:13];
    rd     = instr[11:7];
    rs2    = instr[6:2];
    bit12  = instr[12];
    unique case (instr[1:0])
      2'b00: begin
        unique case (funct3)
          3'd0: return instr[12:5] == '0 ? C_RESERVED_ADDI4SPN_ZERO_IMMEDIATE : C_ADDI4SPN;
          3'd2: return C_LW;
          3'd6: return C_SW;
          3'd1: return C_RESERVED_Q0_FUNCT3_1;
          3'd3: return C_RESERVED_Q0_FUNCT3_3;
          3'd4: return C_RESERVED_Q0_FUNCT3_4;
          3'd5: return C_RESERVED_Q0_FUNCT3_5;
          default: return C_RESERVED_Q0_FUNCT3_7;
        endcase
      end
      2'b01: begin
        unique case (funct3)
          3'd0: return rd == '0 ? C_NOP : C_ADDI;
          3'd1: return C_JAL;
          3'd2: return C_LI;
          3'd3: begin
            if (rd == 5'd2) begin
              return {bit12, rs2} == '0 ? C_RESERVED_ADDI16SP_ZERO_IMMEDIATE : C_ADDI16SP;
            end
            return {bit12, rs2} == '0 ? C_RESERVED_LUI_ZERO_IMMEDIATE : C_LUI;
          end
          3'd4: begin
            unique case (instr[11:10])
              2'd0: return bit12 ? C_SHIFT_SRLI_SHAMT5 : C_SRLI;
              2'd1: return bit12 ? C_SHIFT_SRAI_SHAMT5 : C_SRAI;
              2'd2: return C_ANDI;
              default: begin
                if (bit12) begin
                  return C_RESERVED_Q1_SUBW_ADDW;
                end
                unique case (instr[6:5])
                  2'd0: return C_SUB;
                  2'd1: return C_XOR;
                  2'd2: return C_OR;
                  default: return C_AND;
                endcase
              end
            endcase
          end
          3'd5: return C_J;
          3'd6: return C_BEQZ;
          default: return C_BNEZ;
        endcase
      end
      2'b10: begin
        unique case (funct3)
          3'd0: return bit12 ? C_SHIFT_SLLI_SHAMT5 : C_SLLI;
          3'd2: return rd == '0 ? C_RESERVED_LWSP_RD_ZERO : C_LWSP;
          3'd4: begin
            if (!bit12) begin
              if (rs2 == '0) begin
                return rd == '0 ? C_RESERVED_JR_RS1_ZERO : C_JR;
              end
              return C_MV;
            end
            if (rs2 == '0) begin
              return rd == '0 ? C_EBREAK : C_JALR;
            end
            return C_ADD;
          end
          3'd6: return C_SWSP;
          3'd1: return C_RESERVED_Q2_FUNCT3_1;
          3'd3: return C_RESERVED_Q2_FUNCT3_3;
          3'd5: return C_RESERVED_Q2_FUNCT3_5;
          default: return C_RESERVED_Q2_FUNCT3_7;
        endcase
      end
      default: return C_NONE;
    endcase
  endfunction

  // Compressed HINTs: register writes to x0, and c.addi and c.slli that change nothing
  function automatic logic compressed_hint(compressed_form_e form, logic [15:0] instr);
    logic zero_immediate;
    zero_immediate = {instr[12], instr[6:2]} == '0;
    unique case (form)
      C_NOP: return !zero_immediate;
      C_ADDI: return zero_immediate;
      C_LI, C_MV, C_ADD: return instr[11:7] == '0;
      C_LUI: return instr[11:7] == '0;
      C_SLLI: return instr[11:7] == '0 || instr[6:2] == '0;
      default: return 1'b0;
    endcase
  endfunction

  localparam logic [6:0] OPCODE_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPCODE_OP = 7'b0110011;
  localparam logic [6:0] OPCODE_LUI = 7'b0110111;
  localparam logic [6:0] OPCODE_AUIPC = 7'b0010111;
  localparam logic [6:0] OPCODE_SYSTEM = 7'b1110011;
  localparam logic [31:0] INSTR_NOP = 32'h0000_0013;

  compressed_form_e form;
  logic             base;
  logic [6:0]       opcode;
  logic [2:0]       funct3;
  logic             system;
  logic             base_hint;

  assign form   = compressed_form(instr_i[15:0]);
  assign base   = instr_i[1:0] == 2'b11;
  assign opcode = instr_i[6:0];
  assign funct3 = instr_i[14:12];
  assign system = base && opcode == OPCODE_SYSTEM;
  assign base_hint = base && instr_i[11:7] == '0 && instr_i != INSTR_NOP
      && (opcode == OPCODE_OP_IMM || opcode == OPCODE_OP || opcode == OPCODE_LUI
      || opcode == OPCODE_AUIPC);

  always_comb begin
    // Compressed forms
    c_addi4spn : cover (form == C_ADDI4SPN);
    c_lw : cover (form == C_LW);
    c_sw : cover (form == C_SW);
    c_nop : cover (form == C_NOP);
    c_addi : cover (form == C_ADDI);
    c_jal : cover (form == C_JAL);
    c_li : cover (form == C_LI);
    c_addi16sp : cover (form == C_ADDI16SP);
    c_lui : cover (form == C_LUI);
    c_srli : cover (form == C_SRLI);
    c_srai : cover (form == C_SRAI);
    c_andi : cover (form == C_ANDI);
    c_sub : cover (form == C_SUB);
    c_xor : cover (form == C_XOR);
    c_or : cover (form == C_OR);
    c_and : cover (form == C_AND);
    c_j : cover (form == C_J);
    c_beqz : cover (form == C_BEQZ);
    c_bnez : cover (form == C_BNEZ);
    c_slli : cover (form == C_SLLI);
    c_lwsp : cover (form == C_LWSP);
    c_jr : cover (form == C_JR);
    c_mv : cover (form == C_MV);
    c_ebreak : cover (form == C_EBREAK);
    c_jalr : cover (form == C_JALR);
    c_add : cover (form == C_ADD);
    c_swsp : cover (form == C_SWSP);

    // Reserved compressed encodings
    reserved_addi4spn_zero_immediate : cover (form == C_RESERVED_ADDI4SPN_ZERO_IMMEDIATE);
    reserved_q0_funct3_1 : cover (form == C_RESERVED_Q0_FUNCT3_1);
    reserved_q0_funct3_3 : cover (form == C_RESERVED_Q0_FUNCT3_3);
    reserved_q0_funct3_4 : cover (form == C_RESERVED_Q0_FUNCT3_4);
    reserved_q0_funct3_5 : cover (form == C_RESERVED_Q0_FUNCT3_5);
    reserved_q0_funct3_7 : cover (form == C_RESERVED_Q0_FUNCT3_7);
    reserved_addi16sp_zero_immediate : cover (form == C_RESERVED_ADDI16SP_ZERO_IMMEDIATE);
    reserved_lui_zero_immediate : cover (form == C_RESERVED_LUI_ZERO_IMMEDIATE);
    reserved_q1_subw_addw : cover (form == C_RESERVED_Q1_SUBW_ADDW);
    reserved_q2_funct3_1 : cover (form == C_RESERVED_Q2_FUNCT3_1);
    reserved_q2_funct3_3 : cover (form == C_RESERVED_Q2_FUNCT3_3);
    reserved_q2_funct3_5 : cover (form == C_RESERVED_Q2_FUNCT3_5);
    reserved_q2_funct3_7 : cover (form == C_RESERVED_Q2_FUNCT3_7);
    reserved_lwsp_rd_zero : cover (form == C_RESERVED_LWSP_RD_ZERO);
    reserved_jr_rs1_zero : cover (form == C_RESERVED_JR_RS1_ZERO);
    c_srli_shamt5 : cover (form == C_SHIFT_SRLI_SHAMT5);
    c_srai_shamt5 : cover (form == C_SHIFT_SRAI_SHAMT5);
    c_slli_shamt5 : cover (form == C_SHIFT_SLLI_SHAMT5);

    // HINTs
    compressed_hint_form : cover (compressed_hint(form, instr_i[15:0]));
    base_hint_form : cover (base_hint);

    // SYSTEM
    system_ecall : cover (instr_i == 32'h0000_0073);
    system_ebreak : cover (instr_i == 32'h0010_0073);
    system_mret : cover (instr_i == 32'h3020_0073);
    system_wfi : cover (instr_i == 32'h1050_0073);
    system_other_funct3_0 : cover (system && funct3 == 3'd0 && instr_i != 32'h0000_0073
        && instr_i != 32'h0010_0073 && instr_i != 32'h3020_0073 && instr_i != 32'h1050_0073);
    system_csrrw : cover (system && funct3 == 3'd1);
    system_csrrs : cover (system && funct3 == 3'd2);
    system_csrrc : cover (system && funct3 == 3'd3);
    system_funct3_4 : cover (system && funct3 == 3'd4);
    system_csrrwi : cover (system && funct3 == 3'd5);
    system_csrrsi : cover (system && funct3 == 3'd6);
    system_csrrci : cover (system && funct3 == 3'd7);

    // 32-bit shifts with shamt[5] set
    slli_shamt5 : cover (base && opcode == OPCODE_OP_IMM && funct3 == 3'd1 && instr_i[25]);
    srli_shamt5 : cover (base && opcode == OPCODE_OP_IMM && funct3 == 3'd5 && !instr_i[30] && instr_i[25]);
    srai_shamt5 : cover (base && opcode == OPCODE_OP_IMM && funct3 == 3'd5 && instr_i[30] && instr_i[25]);
  end
endmodule

bind ams_decoder ams_decoder_cover u_decoder_cover (.*);
