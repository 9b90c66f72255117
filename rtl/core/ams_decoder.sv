// RV32IMC decoder with Zicsr, Zifencei and Zfinx.
// A compressed instruction is first expanded to its 32-bit form, then one set
// of tables gives the class, register fields, immediate and operation. Fields
// that the format does not have are zero, and every illegal or reserved
// encoding gives CLASS_ILLEGAL with all enables low. A float op with the
// dynamic rounding mode is legal here, since the frm check belongs to ID.
module ams_decoder
  import ams_pkg::*;
  import ams_fpu_pkg::*;
(
    input  logic     [31:0] instr_i,
    output decoded_t        decoded_o
);

  // Major opcodes
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;
  localparam logic [6:0] OPC_OP_FP = 7'b1010011;
  localparam logic [6:0] OPC_MADD = 7'b1000011;
  localparam logic [6:0] OPC_MSUB = 7'b1000111;
  localparam logic [6:0] OPC_NMSUB = 7'b1001011;
  localparam logic [6:0] OPC_NMADD = 7'b1001111;

  localparam logic [6:0] FUNCT7_BASE = 7'b0000000;
  localparam logic [6:0] FUNCT7_ALT = 7'b0100000;
  localparam logic [6:0] FUNCT7_MULDIV = 7'b0000001;

  // OP-FP, single precision (fmt 00 in the low bits)
  localparam logic [6:0] FUNCT7_FADD = 7'b0000000;
  localparam logic [6:0] FUNCT7_FSUB = 7'b0000100;
  localparam logic [6:0] FUNCT7_FMUL = 7'b0001000;
  localparam logic [6:0] FUNCT7_FDIV = 7'b0001100;
  localparam logic [6:0] FUNCT7_FSQRT = 7'b0101100;
  localparam logic [6:0] FUNCT7_FSGNJ = 7'b0010000;
  localparam logic [6:0] FUNCT7_FMINMAX = 7'b0010100;
  localparam logic [6:0] FUNCT7_FCMP = 7'b1010000;
  localparam logic [6:0] FUNCT7_FCLASS = 7'b1110000;
  localparam logic [6:0] FUNCT7_FCVT_W_S = 7'b1100000;
  localparam logic [6:0] FUNCT7_FCVT_S_W = 7'b1101000;
  localparam logic [1:0] FMT_SINGLE = 2'b00;

  // Reserved rounding modes
  localparam logic [2:0] RM_RESERVED_5 = 3'b101;
  localparam logic [2:0] RM_RESERVED_6 = 3'b110;

  // SYSTEM instructions with funct3 zero, matched on the whole word
  localparam logic [31:0] INSTR_ECALL = 32'h0000_0073;
  localparam logic [31:0] INSTR_EBREAK = 32'h0010_0073;
  localparam logic [31:0] INSTR_MRET = 32'h3020_0073;
  localparam logic [31:0] INSTR_WFI = 32'h1050_0073;

  logic            compressed;
  logic     [31:0] expanded;
  logic            expand_illegal;
  logic     [31:0] instr;

  logic     [ 6:0] opcode;
  logic     [ 2:0] funct3;
  logic     [ 6:0] funct7;
  logic     [ 4:0] rd;
  logic     [ 4:0] rs1;
  logic     [ 4:0] rs2;
  logic     [ 4:0] rs3;
  logic     [31:0] imm_i;
  logic     [31:0] imm_s;
  logic     [31:0] imm_b;
  logic     [31:0] imm_u;
  logic     [31:0] imm_j;
  logic     [31:0] imm_shamt;
  logic     [31:0] imm_uimm;

  decoded_t        decoded;
  logic            illegal;
  logic            rm_used;

  // Expansion
  ams_rvc_expand u_rvc_expand (
      .instr_i  (instr_i[15:0]),
      .instr_o  (expanded),
      .illegal_o(expand_illegal)
  );

  assign compressed = instr_i[1:0] != 2'b11;
  assign instr = compressed ? expanded : instr_i;

  // Fields and immediates
  assign opcode = instr[6:0];
  assign funct3 = instr[14:12];
  assign funct7 = instr[31:25];
  assign rd = instr[11:7];
  assign rs1 = instr[19:15];
  assign rs2 = instr[24:20];
  assign rs3 = instr[31:27];

  assign imm_i = {{20{instr[31]}}, instr[31:20]};
  assign imm_s = {{20{instr[31]}}, instr[31:25], instr[11:7]};
  assign imm_b = {{19{instr[31]}}, instr[31], instr[7], instr[30:25], instr[11:8], 1'b0};
  assign imm_u = {instr[31:12], 12'd0};
  assign imm_j = {{11{instr[31]}}, instr[31], instr[19:12], instr[20], instr[30:21], 1'b0};
  assign imm_shamt = {27'd0, instr[24:20]};
  assign imm_uimm = {27'd0, instr[19:15]};

  // Format tables
  always_comb begin
    decoded = '0;
    decoded.cls = CLASS_ILLEGAL;
    illegal = 1'b0;
    rm_used = 1'b0;

    unique case (opcode)
      OPC_LUI: begin
        decoded.cls = CLASS_ALU;
        decoded.rd = rd;
        decoded.imm = imm_u;
        decoded.alu_op = ALU_PASSB;
        decoded.src_a = SRC_A_ZERO;
        decoded.src_b_imm = 1'b1;
      end

      OPC_AUIPC: begin
        decoded.cls = CLASS_ALU;
        decoded.rd = rd;
        decoded.imm = imm_u;
        decoded.src_a = SRC_A_PC;
        decoded.src_b_imm = 1'b1;
      end

      OPC_JAL: begin
        decoded.cls = CLASS_JAL;
        decoded.rd  = rd;
        decoded.imm = imm_j;
      end

      OPC_JALR: begin
        decoded.cls = CLASS_JALR;
        decoded.rd = rd;
        decoded.rs1 = rs1;
        decoded.rs1_en = 1'b1;
        decoded.imm = imm_i;
        illegal = funct3 != 3'b000;
      end

      OPC_BRANCH: begin
        decoded.cls = CLASS_BRANCH;
        decoded.rs1 = rs1;
        decoded.rs2 = rs2;
        decoded.rs1_en = 1'b1;
        decoded.rs2_en = 1'b1;
        decoded.imm = imm_b;
        decoded.br_op = branch_op_e'(funct3);
        illegal = funct3[2:1] == 2'b01;
      end

      OPC_LOAD: begin
        decoded.cls = CLASS_LOAD;
        decoded.rd = rd;
        decoded.rs1 = rs1;
        decoded.rs1_en = 1'b1;
        decoded.imm = imm_i;
        decoded.mem_size = mem_size_e'(funct3[1:0]);
        decoded.mem_unsigned = funct3[2];
        illegal = (funct3[1:0] == 2'b11) || (funct3 == 3'b110);
      end

      OPC_STORE: begin
        decoded.cls = CLASS_STORE;
        decoded.rs1 = rs1;
        decoded.rs2 = rs2;
        decoded.rs1_en = 1'b1;
        decoded.rs2_en = 1'b1;
        decoded.imm = imm_s;
        decoded.mem_size = mem_size_e'(funct3[1:0]);
        illegal = funct3[2] || (funct3[1:0] == 2'b11);
      end

      OPC_OP_IMM: begin
        decoded.cls = CLASS_ALU;
        decoded.rd = rd;
        decoded.rs1 = rs1;
        decoded.rs1_en = 1'b1;
        decoded.imm = imm_i;
        decoded.src_b_imm = 1'b1;
        unique case (funct3)
          3'b000: decoded.alu_op = ALU_ADD;
          3'b010: decoded.alu_op = ALU_SLT;
          3'b011: decoded.alu_op = ALU_SLTU;
          3'b100: decoded.alu_op = ALU_XOR;
          3'b110: decoded.alu_op = ALU_OR;
          3'b111: decoded.alu_op = ALU_AND;
          3'b001: begin
            decoded.alu_op = ALU_SLL;
            decoded.imm = imm_shamt;
            illegal = funct7 != FUNCT7_BASE;
          end
          default: begin
            decoded.alu_op = funct7[5] ? ALU_SRA : ALU_SRL;
            decoded.imm = imm_shamt;
            illegal = (funct7 != FUNCT7_BASE) && (funct7 != FUNCT7_ALT);
          end
        endcase
      end

      OPC_OP: begin
        decoded.cls = CLASS_ALU;
        decoded.rd = rd;
        decoded.rs1 = rs1;
        decoded.rs2 = rs2;
        decoded.rs1_en = 1'b1;
        decoded.rs2_en = 1'b1;
        unique case (funct7)
          FUNCT7_BASE: begin
            unique case (funct3)
              3'b000:  decoded.alu_op = ALU_ADD;
              3'b001:  decoded.alu_op = ALU_SLL;
              3'b010:  decoded.alu_op = ALU_SLT;
              3'b011:  decoded.alu_op = ALU_SLTU;
              3'b100:  decoded.alu_op = ALU_XOR;
              3'b101:  decoded.alu_op = ALU_SRL;
              3'b110:  decoded.alu_op = ALU_OR;
              default: decoded.alu_op = ALU_AND;
            endcase
          end
          FUNCT7_ALT: begin
            decoded.alu_op = funct3[2] ? ALU_SRA : ALU_SUB;
            illegal = (funct3 != 3'b000) && (funct3 != 3'b101);
          end
          FUNCT7_MULDIV: begin
            decoded.cls   = funct3[2] ? CLASS_DIV : CLASS_MUL;
            decoded.md_op = muldiv_op_e'(funct3);
          end
          default: illegal = 1'b1;
        endcase
      end

      OPC_MISC_MEM: begin
        unique case (funct3)
          3'b000:  decoded.cls = CLASS_FENCE;
          3'b001:  decoded.cls = CLASS_FENCE_I;
          default: illegal = 1'b1;
        endcase
      end

      OPC_SYSTEM: begin
        if (funct3 == 3'b000) begin
          decoded.cls = CLASS_SYSTEM;
          unique case (instr)
            INSTR_ECALL:  decoded.sys_op = SYS_ECALL;
            INSTR_EBREAK: decoded.sys_op = SYS_EBREAK;
            INSTR_MRET:   decoded.sys_op = SYS_MRET;
            INSTR_WFI:    decoded.sys_op = SYS_WFI;
            default:      illegal = 1'b1;
          endcase
        end else begin
          decoded.cls = CLASS_CSR;
          decoded.rd = rd;
          decoded.rs1 = rs1;
          decoded.rs1_en = !funct3[2];
          decoded.csr_op = csr_op_e'(funct3[1:0]);
          decoded.csr_imm = funct3[2];
          decoded.csr_write = (funct3[1:0] == 2'b01) || (rs1 != '0);
          decoded.csr_addr = instr[31:20];
          decoded.imm = funct3[2] ? imm_uimm : '0;
          illegal = funct3[1:0] == 2'b00;
        end
      end

      OPC_OP_FP: begin
        decoded.cls = CLASS_FPU;
        decoded.rd = rd;
        decoded.rs1 = rs1;
        decoded.rs2 = rs2;
        decoded.rs1_en = 1'b1;
        decoded.rs2_en = 1'b1;
        unique case (funct7)
          FUNCT7_FADD: begin
            decoded.fpu_op = FPU_ADD;
            rm_used = 1'b1;
          end
          FUNCT7_FSUB: begin
            decoded.fpu_op = FPU_SUB;
            rm_used = 1'b1;
          end
          FUNCT7_FMUL: begin
            decoded.fpu_op = FPU_MUL;
            rm_used = 1'b1;
          end
          FUNCT7_FDIV: begin
            decoded.cls = CLASS_FPU_ITER;
            decoded.fpu_op = FPU_DIV;
            rm_used = 1'b1;
          end
          FUNCT7_FSQRT: begin
            decoded.cls = CLASS_FPU_ITER;
            decoded.fpu_op = FPU_SQRT;
            decoded.rs2 = '0;
            decoded.rs2_en = 1'b0;
            rm_used = 1'b1;
            illegal = rs2 != '0;
          end
          FUNCT7_FSGNJ: begin
            unique case (funct3)
              3'b000:  decoded.fpu_op = FPU_SGNJ;
              3'b001:  decoded.fpu_op = FPU_SGNJN;
              3'b010:  decoded.fpu_op = FPU_SGNJX;
              default: illegal = 1'b1;
            endcase
          end
          FUNCT7_FMINMAX: begin
            decoded.fpu_op = funct3[0] ? FPU_MAX : FPU_MIN;
            illegal = funct3[2:1] != 2'b00;
          end
          FUNCT7_FCMP: begin
            unique case (funct3)
              3'b000:  decoded.fpu_op = FPU_LE;
              3'b001:  decoded.fpu_op = FPU_LT;
              3'b010:  decoded.fpu_op = FPU_EQ;
              default: illegal = 1'b1;
            endcase
          end
          // funct3 000 here is fmv.x.w, which Zfinx drops
          FUNCT7_FCLASS: begin
            decoded.fpu_op = FPU_CLASS;
            decoded.rs2 = '0;
            decoded.rs2_en = 1'b0;
            illegal = (funct3 != 3'b001) || (rs2 != '0);
          end
          FUNCT7_FCVT_W_S: begin
            decoded.fpu_op = rs2[0] ? FPU_CVT_WU_S : FPU_CVT_W_S;
            decoded.rs2 = '0;
            decoded.rs2_en = 1'b0;
            rm_used = 1'b1;
            illegal = rs2[4:1] != '0;
          end
          FUNCT7_FCVT_S_W: begin
            decoded.fpu_op = rs2[0] ? FPU_CVT_S_WU : FPU_CVT_S_W;
            decoded.rs2 = '0;
            decoded.rs2_en = 1'b0;
            rm_used = 1'b1;
            illegal = rs2[4:1] != '0;
          end
          default: illegal = 1'b1;
        endcase
      end

      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        decoded.cls = CLASS_FPU;
        decoded.rd = rd;
        decoded.rs1 = rs1;
        decoded.rs2 = rs2;
        decoded.rs3 = rs3;
        decoded.rs1_en = 1'b1;
        decoded.rs2_en = 1'b1;
        decoded.rs3_en = 1'b1;
        unique case (opcode)
          OPC_MADD:  decoded.fpu_op = FPU_MADD;
          OPC_MSUB:  decoded.fpu_op = FPU_MSUB;
          OPC_NMSUB: decoded.fpu_op = FPU_NMSUB;
          default:   decoded.fpu_op = FPU_NMADD;
        endcase
        rm_used = 1'b1;
        illegal = instr[26:25] != FMT_SINGLE;
      end

      default: illegal = 1'b1;
    endcase

    // Rounding mode of the ops that have one
    if (rm_used) begin
      decoded.fpu_rm = fpu_rm_e'(funct3);
      if ((funct3 == RM_RESERVED_5) || (funct3 == RM_RESERVED_6)) begin
        illegal = 1'b1;
      end
    end

    decoded.rd_en = decoded.rd != '0;

    if (illegal || (compressed && expand_illegal)) begin
      decoded = '0;
      decoded.cls = CLASS_ILLEGAL;
    end

    decoded.compressed = compressed;
  end

  assign decoded_o = decoded;

endmodule
