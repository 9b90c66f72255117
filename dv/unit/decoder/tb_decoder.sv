// Decoder unit test
// Assembled compressed and 32-bit pairs must decode alike, 32-bit forms are
// compared with a mask-and-match reference and a float decode, and every 16-bit
// encoding and every float field value is swept for reserved and illegal forms.
module tb_decoder;
  import ams_pkg::*;
  import ams_fpu_pkg::*;

  typedef enum int {
    FMT_U,
    FMT_J,
    FMT_I,
    FMT_SHIFT,
    FMT_S,
    FMT_B,
    FMT_R,
    FMT_CSR,
    FMT_CSR_IMM,
    FMT_NONE
  } format_e;

  typedef struct {
    string        name;
    logic [31:0]  mask;
    logic [31:0]  match;
    format_e      format;
    instr_class_e cls;
    int           op;
  } pattern_t;

  localparam int unsigned MAX_WORDS = 65536;

  pattern_t        patterns    [$];
  logic     [31:0] dut_instr;
  decoded_t        dut_decoded;
  int              errors;
  int              checks;
  int              float_seen  [string];

  ams_decoder u_dut (
      .instr_i  (dut_instr),
      .decoded_o(dut_decoded)
  );

  // Reference table
  function automatic void add(string name, logic [31:0] mask, logic [31:0] match, format_e format,
                              instr_class_e cls, int op);
    pattern_t pattern;
    pattern.name = name;
    pattern.mask = mask;
    pattern.match = match;
    pattern.format = format;
    pattern.cls = cls;
    pattern.op = op;
    patterns.push_back(pattern);
  endfunction

  // The op column takes enums of several widths
  // verilator lint_off WIDTHEXPAND
  function automatic void build_patterns();
    localparam logic [31:0] OPC = 32'h0000_007f;
    localparam logic [31:0] OPC_F3 = 32'h0000_707f;
    localparam logic [31:0] OPC_F3_F7 = 32'hfe00_707f;
    localparam logic [31:0] WORD = 32'hffff_ffff;

    add("lui", OPC, 32'h37, FMT_U, CLASS_ALU, ALU_PASSB);
    add("auipc", OPC, 32'h17, FMT_U, CLASS_ALU, ALU_ADD);
    add("jal", OPC, 32'h6f, FMT_J, CLASS_JAL, 0);
    add("jalr", OPC_F3, 32'h67, FMT_I, CLASS_JALR, 0);

    add("beq", OPC_F3, 32'h0063, FMT_B, CLASS_BRANCH, BR_EQ);
    add("bne", OPC_F3, 32'h1063, FMT_B, CLASS_BRANCH, BR_NE);
    add("blt", OPC_F3, 32'h4063, FMT_B, CLASS_BRANCH, BR_LT);
    add("bge", OPC_F3, 32'h5063, FMT_B, CLASS_BRANCH, BR_GE);
    add("bltu", OPC_F3, 32'h6063, FMT_B, CLASS_BRANCH, BR_LTU);
    add("bgeu", OPC_F3, 32'h7063, FMT_B, CLASS_BRANCH, BR_GEU);

    // Memory ops carry {unsigned, size} in op
    add("lb", OPC_F3, 32'h0003, FMT_I, CLASS_LOAD, 0);
    add("lh", OPC_F3, 32'h1003, FMT_I, CLASS_LOAD, 1);
    add("lw", OPC_F3, 32'h2003, FMT_I, CLASS_LOAD, 2);
    add("lbu", OPC_F3, 32'h4003, FMT_I, CLASS_LOAD, 4);
    add("lhu", OPC_F3, 32'h5003, FMT_I, CLASS_LOAD, 5);
    add("sb", OPC_F3, 32'h0023, FMT_S, CLASS_STORE, 0);
    add("sh", OPC_F3, 32'h1023, FMT_S, CLASS_STORE, 1);
    add("sw", OPC_F3, 32'h2023, FMT_S, CLASS_STORE, 2);

    add("addi", OPC_F3, 32'h0013, FMT_I, CLASS_ALU, ALU_ADD);
    add("slti", OPC_F3, 32'h2013, FMT_I, CLASS_ALU, ALU_SLT);
    add("sltiu", OPC_F3, 32'h3013, FMT_I, CLASS_ALU, ALU_SLTU);
    add("xori", OPC_F3, 32'h4013, FMT_I, CLASS_ALU, ALU_XOR);
    add("ori", OPC_F3, 32'h6013, FMT_I, CLASS_ALU, ALU_OR);
    add("andi", OPC_F3, 32'h7013, FMT_I, CLASS_ALU, ALU_AND);
    add("slli", OPC_F3_F7, 32'h0000_1013, FMT_SHIFT, CLASS_ALU, ALU_SLL);
    add("srli", OPC_F3_F7, 32'h0000_5013, FMT_SHIFT, CLASS_ALU, ALU_SRL);
    add("srai", OPC_F3_F7, 32'h4000_5013, FMT_SHIFT, CLASS_ALU, ALU_SRA);

    add("add", OPC_F3_F7, 32'h0000_0033, FMT_R, CLASS_ALU, ALU_ADD);
    add("sub", OPC_F3_F7, 32'h4000_0033, FMT_R, CLASS_ALU, ALU_SUB);
    add("sll", OPC_F3_F7, 32'h0000_1033, FMT_R, CLASS_ALU, ALU_SLL);
    add("slt", OPC_F3_F7, 32'h0000_2033, FMT_R, CLASS_ALU, ALU_SLT);
    add("sltu", OPC_F3_F7, 32'h0000_3033, FMT_R, CLASS_ALU, ALU_SLTU);
    add("xor", OPC_F3_F7, 32'h0000_4033, FMT_R, CLASS_ALU, ALU_XOR);
    add("srl", OPC_F3_F7, 32'h0000_5033, FMT_R, CLASS_ALU, ALU_SRL);
    add("sra", OPC_F3_F7, 32'h4000_5033, FMT_R, CLASS_ALU, ALU_SRA);
    add("or", OPC_F3_F7, 32'h0000_6033, FMT_R, CLASS_ALU, ALU_OR);
    add("and", OPC_F3_F7, 32'h0000_7033, FMT_R, CLASS_ALU, ALU_AND);

    add("mul", OPC_F3_F7, 32'h0200_0033, FMT_R, CLASS_MUL, MD_MUL);
    add("mulh", OPC_F3_F7, 32'h0200_1033, FMT_R, CLASS_MUL, MD_MULH);
    add("mulhsu", OPC_F3_F7, 32'h0200_2033, FMT_R, CLASS_MUL, MD_MULHSU);
    add("mulhu", OPC_F3_F7, 32'h0200_3033, FMT_R, CLASS_MUL, MD_MULHU);
    add("div", OPC_F3_F7, 32'h0200_4033, FMT_R, CLASS_DIV, MD_DIV);
    add("divu", OPC_F3_F7, 32'h0200_5033, FMT_R, CLASS_DIV, MD_DIVU);
    add("rem", OPC_F3_F7, 32'h0200_6033, FMT_R, CLASS_DIV, MD_REM);
    add("remu", OPC_F3_F7, 32'h0200_7033, FMT_R, CLASS_DIV, MD_REMU);

    add("fence", OPC_F3, 32'h000f, FMT_NONE, CLASS_FENCE, 0);
    add("fence.i", OPC_F3, 32'h100f, FMT_NONE, CLASS_FENCE_I, 0);

    add("ecall", WORD, 32'h0000_0073, FMT_NONE, CLASS_SYSTEM, SYS_ECALL);
    add("ebreak", WORD, 32'h0010_0073, FMT_NONE, CLASS_SYSTEM, SYS_EBREAK);
    add("mret", WORD, 32'h3020_0073, FMT_NONE, CLASS_SYSTEM, SYS_MRET);
    add("wfi", WORD, 32'h1050_0073, FMT_NONE, CLASS_SYSTEM, SYS_WFI);

    add("csrrw", OPC_F3, 32'h1073, FMT_CSR, CLASS_CSR, CSR_OP_RW);
    add("csrrs", OPC_F3, 32'h2073, FMT_CSR, CLASS_CSR, CSR_OP_RS);
    add("csrrc", OPC_F3, 32'h3073, FMT_CSR, CLASS_CSR, CSR_OP_RC);
    add("csrrwi", OPC_F3, 32'h5073, FMT_CSR_IMM, CLASS_CSR, CSR_OP_RW);
    add("csrrsi", OPC_F3, 32'h6073, FMT_CSR_IMM, CLASS_CSR, CSR_OP_RS);
    add("csrrci", OPC_F3, 32'h7073, FMT_CSR_IMM, CLASS_CSR, CSR_OP_RC);
  endfunction
  // verilator lint_on WIDTHEXPAND

  // Float opcodes
  localparam int RM_LEGAL[6] = '{0, 1, 2, 3, 4, 7};
  localparam logic [6:0] OPC_LOAD_FP = 7'h07;
  localparam logic [6:0] OPC_STORE_FP = 7'h27;
  localparam logic [6:0] OPC_MADD = 7'h43;
  localparam logic [6:0] OPC_MSUB = 7'h47;
  localparam logic [6:0] OPC_NMSUB = 7'h4b;
  localparam logic [6:0] OPC_NMADD = 7'h4f;
  localparam logic [6:0] OPC_OP_FP = 7'h53;

  function automatic bit is_float_opcode(logic [6:0] opcode);
    return opcode inside {OPC_LOAD_FP, OPC_STORE_FP, OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD,
                          OPC_OP_FP};
  endfunction

  // rm 101 and 110 are reserved, 111 is left to ID
  function automatic bit rm_legal(logic [2:0] rm);
    return rm != 3'b101 && rm != 3'b110;
  endfunction

  // Reference decode of the float opcodes, written from the Zfinx instruction
  // table. Every name that decodes legal gets a key in float_seen.
  function automatic decoded_t reference_float(logic [31:0] word, output string name);
    decoded_t       expected;
    logic     [6:0] opcode;
    logic     [6:0] funct7;
    logic     [2:0] rm;
    logic     [4:0] rs2_field;
    bit             has_rm;
    bit             has_rs2;
    bit             legal;

    expected = '0;
    expected.cls = CLASS_ILLEGAL;
    name = "illegal";
    opcode = word[6:0];
    funct7 = word[31:25];
    rm = word[14:12];
    rs2_field = word[24:20];
    has_rm = 1'b0;
    has_rs2 = 1'b1;
    legal = 1'b1;

    // Only single format
    if (word[26:25] != 2'b00) return expected;

    unique case (opcode)
      OPC_MADD: begin
        name = "fmadd.s";
        expected.fpu_op = FPU_MADD;
      end
      OPC_MSUB: begin
        name = "fmsub.s";
        expected.fpu_op = FPU_MSUB;
      end
      OPC_NMSUB: begin
        name = "fnmsub.s";
        expected.fpu_op = FPU_NMSUB;
      end
      OPC_NMADD: begin
        name = "fnmadd.s";
        expected.fpu_op = FPU_NMADD;
      end
      OPC_OP_FP: begin
        unique case (funct7)
          7'b0000000: begin
            name = "fadd.s";
            expected.fpu_op = FPU_ADD;
            has_rm = 1'b1;
          end
          7'b0000100: begin
            name = "fsub.s";
            expected.fpu_op = FPU_SUB;
            has_rm = 1'b1;
          end
          7'b0001000: begin
            name = "fmul.s";
            expected.fpu_op = FPU_MUL;
            has_rm = 1'b1;
          end
          7'b0001100: begin
            name = "fdiv.s";
            expected.fpu_op = FPU_DIV;
            has_rm = 1'b1;
          end
          7'b0101100: begin
            name = "fsqrt.s";
            expected.fpu_op = FPU_SQRT;
            has_rm = 1'b1;
            has_rs2 = 1'b0;
            legal = rs2_field == 5'd0;
          end
          7'b0010000: begin
            legal = rm <= 3'b010;
            name = rm == 3'b000 ? "fsgnj.s" : rm == 3'b001 ? "fsgnjn.s" : "fsgnjx.s";
            expected.fpu_op = rm == 3'b000 ? FPU_SGNJ : rm == 3'b001 ? FPU_SGNJN : FPU_SGNJX;
          end
          7'b0010100: begin
            legal = rm <= 3'b001;
            name = rm == 3'b000 ? "fmin.s" : "fmax.s";
            expected.fpu_op = rm == 3'b000 ? FPU_MIN : FPU_MAX;
          end
          7'b1010000: begin
            legal = rm <= 3'b010;
            name = rm == 3'b000 ? "fle.s" : rm == 3'b001 ? "flt.s" : "feq.s";
            expected.fpu_op = rm == 3'b000 ? FPU_LE : rm == 3'b001 ? FPU_LT : FPU_EQ;
          end
          7'b1110000: begin
            // funct3 000 with rs2 0 is fmv.x.w, which Zfinx removes
            legal = rm == 3'b001 && rs2_field == 5'd0;
            name = "fclass.s";
            expected.fpu_op = FPU_CLASS;
            has_rs2 = 1'b0;
          end
          7'b1100000: begin
            legal = rs2_field <= 5'd1;
            name = rs2_field == 5'd0 ? "fcvt.w.s" : "fcvt.wu.s";
            expected.fpu_op = rs2_field == 5'd0 ? FPU_CVT_W_S : FPU_CVT_WU_S;
            has_rm = 1'b1;
            has_rs2 = 1'b0;
          end
          7'b1101000: begin
            legal = rs2_field <= 5'd1;
            name = rs2_field == 5'd0 ? "fcvt.s.w" : "fcvt.s.wu";
            expected.fpu_op = rs2_field == 5'd0 ? FPU_CVT_S_W : FPU_CVT_S_WU;
            has_rm = 1'b1;
            has_rs2 = 1'b0;
          end
          default: legal = 1'b0;
        endcase
      end
      default: legal = 1'b0;  // LOAD-FP, STORE-FP
    endcase

    if (opcode != OPC_OP_FP) begin
      has_rm = 1'b1;
      expected.rs3 = word[31:27];
      expected.rs3_en = 1'b1;
    end
    if (has_rm && !rm_legal(rm)) legal = 1'b0;
    if (!legal) begin
      name = "illegal";
      expected = '0;
      expected.cls = CLASS_ILLEGAL;
      return expected;
    end

    expected.cls = expected.fpu_op inside {FPU_DIV, FPU_SQRT} ? CLASS_FPU_ITER : CLASS_FPU;
    expected.rd = word[11:7];
    expected.rd_en = expected.rd != 5'd0;
    expected.rs1 = word[19:15];
    expected.rs1_en = 1'b1;
    if (has_rs2) begin
      expected.rs2 = rs2_field;
      expected.rs2_en = 1'b1;
    end
    if (has_rm) expected.fpu_rm = fpu_rm_e'(rm);
    return expected;
  endfunction

  // Reference decode of a 32-bit word. Fields an instruction does not use are zero.
  function automatic decoded_t reference_decode(logic [31:0] word, output string name);
    decoded_t       expected;
    int             hit;
    pattern_t       pattern;
    logic     [4:0] rd_field;
    logic     [4:0] rs1_field;
    logic     [4:0] rs2_field;

    if (is_float_opcode(word[6:0])) return reference_float(word, name);

    expected = '0;
    expected.cls = CLASS_ILLEGAL;
    name = "illegal";
    hit = -1;
    foreach (patterns[index]) begin
      if ((word & patterns[index].mask) == patterns[index].match) begin
        if (hit >= 0) $fatal(1, "reference table overlaps at %08h", word);
        hit = index;
      end
    end
    if (hit < 0) return expected;

    pattern = patterns[hit];
    name = pattern.name;
    rd_field = word[11:7];
    rs1_field = word[19:15];
    rs2_field = word[24:20];
    expected.cls = pattern.cls;

    case (pattern.format)
      FMT_U: begin
        expected.rd  = rd_field;
        expected.imm = word & 32'hffff_f000;
      end
      FMT_J: begin
        expected.rd  = rd_field;
        expected.imm = 32'($signed({word[31], word[19:12], word[20], word[30:21], 1'b0}));
      end
      FMT_I: begin
        expected.rd = rd_field;
        expected.rs1 = rs1_field;
        expected.rs1_en = 1'b1;
        expected.imm = 32'($signed(word[31:20]));
      end
      FMT_SHIFT: begin
        expected.rd = rd_field;
        expected.rs1 = rs1_field;
        expected.rs1_en = 1'b1;
        expected.imm = 32'(word[24:20]);
      end
      FMT_S: begin
        expected.rs1 = rs1_field;
        expected.rs2 = rs2_field;
        expected.rs1_en = 1'b1;
        expected.rs2_en = 1'b1;
        expected.imm = 32'($signed({word[31:25], word[11:7]}));
      end
      FMT_B: begin
        expected.rs1 = rs1_field;
        expected.rs2 = rs2_field;
        expected.rs1_en = 1'b1;
        expected.rs2_en = 1'b1;
        expected.imm = 32'($signed({word[31], word[7], word[30:25], word[11:8], 1'b0}));
      end
      FMT_R: begin
        expected.rd = rd_field;
        expected.rs1 = rs1_field;
        expected.rs2 = rs2_field;
        expected.rs1_en = 1'b1;
        expected.rs2_en = 1'b1;
      end
      FMT_CSR, FMT_CSR_IMM: begin
        expected.rd = rd_field;
        expected.rs1 = rs1_field;
        expected.rs1_en = pattern.format == FMT_CSR;
        expected.csr_imm = pattern.format == FMT_CSR_IMM;
        expected.imm = (pattern.format == FMT_CSR_IMM) ? 32'(rs1_field) : 32'd0;
        expected.csr_addr = word[31:20];
        expected.csr_op = csr_op_e'(pattern.op);
        expected.csr_write = (csr_op_e'(pattern.op) == CSR_OP_RW) || (rs1_field != 5'd0);
      end
      default: ;
    endcase
    expected.rd_en = expected.rd != 5'd0;

    case (pattern.cls)
      CLASS_ALU: begin
        expected.alu_op = alu_op_e'(pattern.op);
        expected.src_b_imm = pattern.format != FMT_R;
        if (name == "lui") expected.src_a = SRC_A_ZERO;
        else if (name == "auipc") expected.src_a = SRC_A_PC;
      end
      CLASS_BRANCH: expected.br_op = branch_op_e'(pattern.op);
      CLASS_MUL, CLASS_DIV: expected.md_op = muldiv_op_e'(pattern.op);
      CLASS_LOAD, CLASS_STORE: begin
        expected.mem_size = mem_size_e'(pattern.op[1:0]);
        expected.mem_unsigned = pattern.op[2];
      end
      CLASS_SYSTEM: expected.sys_op = sys_op_e'(pattern.op);
      default: ;
    endcase
    return expected;
  endfunction

  // Reserved and unsupported compressed encodings, from the compressed
  // instruction listing
  function automatic logic compressed_legal(logic [15:0] half);
    logic [2:0] funct3;
    logic [4:0] rd_field;
    logic [4:0] rs2_field;
    logic       bit12;
    funct3 = half[15:13];
    rd_field = half[11:7];
    rs2_field = half[6:2];
    bit12 = half[12];
    case (half[1:0])
      2'b00: begin
        if (funct3 == 3'b000) return half[12:5] != 8'd0;  // c.addi4spn
        return (funct3 == 3'b010) || (funct3 == 3'b110);  // c.lw, c.sw
      end
      2'b01: begin
        if (funct3 == 3'b011) return {bit12, rs2_field} != 6'd0;  // c.addi16sp, c.lui
        if (funct3 == 3'b100) begin
          if (half[11:10] == 2'b10) return 1'b1;  // c.andi
          return !bit12;  // shamt[5], c.subw, c.addw
        end
        return 1'b1;
      end
      2'b10: begin
        case (funct3)
          3'b000:  return !bit12;  // c.slli
          3'b010:  return rd_field != 5'd0;  // c.lwsp
          3'b100:  return bit12 || (rs2_field != 5'd0) || (rd_field != 5'd0);  // c.jr x0
          3'b110:  return 1'b1;  // c.swsp
          default: return 1'b0;  // floating point
        endcase
      end
      default: return 1'b0;
    endcase
  endfunction

  // Checks
  task automatic apply(logic [31:0] word);
    dut_instr = word;
    #1;
  endtask

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endfunction

  task automatic check_word(logic [31:0] word);
    decoded_t expected;
    string    name;
    expected = reference_decode(word, name);
    apply(word);
    checks++;
    if (expected.cls inside {CLASS_FPU, CLASS_FPU_ITER}) begin
      float_seen[name]++;
      float_seen[$sformatf("%s rm %0d", name, word[14:12])]++;
    end
    if (dut_decoded !== expected) begin
      fail($sformatf("%08h (%s): decoded %p, expected %p", word, name, dut_decoded, expected));
    end
  endtask

  function automatic int read_hex(string path, ref logic [31:0] words[$]);
    int          file;
    logic [31:0] value;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(file, "%h", value) == 1) words.push_back(value);
    $fclose(file);
    return words.size();
  endfunction

  task automatic run_pairs(string rvc_path, string base_path);
    logic [31:0] rvc_words[$];
    logic [31:0] base_words[$];
    decoded_t    from_rvc;
    decoded_t    from_base;
    void'(read_hex(rvc_path, rvc_words));
    void'(read_hex(base_path, base_words));
    if (rvc_words.size() != base_words.size() || rvc_words.size() == 0) begin
      $fatal(1, "pair files hold %0d and %0d entries", rvc_words.size(), base_words.size());
    end
    foreach (rvc_words[index]) begin
      check_word(base_words[index]);
      apply(base_words[index]);
      from_base = dut_decoded;
      apply({$urandom() & 32'hffff_0000} | rvc_words[index]);
      from_rvc = dut_decoded;
      checks++;
      if (from_rvc.cls == CLASS_ILLEGAL || !from_rvc.compressed || from_base.compressed) begin
        fail($sformatf("pair %0d: %04h decodes as %p", index, rvc_words[index], from_rvc));
      end
      from_rvc.compressed = 1'b0;
      if (from_rvc !== from_base) begin
        fail($sformatf(
             "pair %0d: %04h gives %p, %08h gives %p",
             index,
             rvc_words[index],
             from_rvc,
             base_words[index],
             from_base
             ));
      end
    end
    $display("pairs: %0d compressed forms matched their expansions", rvc_words.size());
  endtask

  task automatic run_base(string path);
    logic [31:0] words[$];
    void'(read_hex(path, words));
    if (words.size() == 0) $fatal(1, "%s is empty", path);
    foreach (words[index]) begin
      check_word(words[index]);
      checks++;
      if (dut_decoded.cls == CLASS_ILLEGAL)
        fail($sformatf("%08h decodes as illegal", words[index]));
    end
    $display("base: %0d assembled 32-bit instructions checked from %s", words.size(), path);
  endtask

  // Every halfword, with random upper bits that the decoder must ignore
  task automatic run_compressed_sweep();
    int       legal_count;
    decoded_t reference;
    legal_count = 0;
    for (int value = 0; value < 65536; value++) begin
      logic [15:0] half;
      half = 16'(value);
      if (half[1:0] == 2'b11) continue;
      apply({16'd0, half});
      reference = dut_decoded;
      checks++;
      if (compressed_legal(half)) begin
        legal_count++;
        if (dut_decoded.cls == CLASS_ILLEGAL || !dut_decoded.compressed) begin
          fail($sformatf("%04h should be legal: %p", half, dut_decoded));
        end
      end else begin
        decoded_t expected;
        expected = '0;
        expected.cls = CLASS_ILLEGAL;
        expected.compressed = 1'b1;
        if (dut_decoded !== expected)
          fail($sformatf("%04h should be illegal: %p", half, dut_decoded));
      end
      apply({$urandom() & 32'hffff_0000} | {16'd0, half});
      if (dut_decoded !== reference) fail($sformatf("%04h depends on the upper halfword", half));
    end
    $display("sweep: 49152 compressed encodings, %0d legal", legal_count);
  endtask

  // Every float opcode, funct7, fmt, funct3 or rm and rs2 value, with
  // random registers
  task automatic run_float_sweep();
    localparam logic [6:0] FMA_OPCODES[4] = '{OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD};
    int count;
    int legal_count;
    count = 0;
    legal_count = 0;

    for (int funct7 = 0; funct7 < 128; funct7++) begin
      for (int funct3 = 0; funct3 < 8; funct3++) begin
        for (int rs2 = 0; rs2 < 32; rs2++) begin
          logic [31:0] word;
          word = $urandom();
          word[6:0] = OPC_OP_FP;
          word[14:12] = 3'(funct3);
          word[24:20] = 5'(rs2);
          word[31:25] = 7'(funct7);
          check_word(word);
          count++;
          if (dut_decoded.cls != CLASS_ILLEGAL) legal_count++;
        end
      end
    end

    foreach (FMA_OPCODES[index]) begin
      for (int fmt = 0; fmt < 4; fmt++) begin
        for (int rm = 0; rm < 8; rm++) begin
          for (int rs3 = 0; rs3 < 32; rs3++) begin
            logic [31:0] word;
            word = $urandom();
            word[6:0] = FMA_OPCODES[index];
            word[14:12] = 3'(rm);
            word[26:25] = 2'(fmt);
            word[31:27] = 5'(rs3);
            check_word(word);
            count++;
            if (dut_decoded.cls != CLASS_ILLEGAL) legal_count++;
          end
        end
      end
    end

    // LOAD-FP and STORE-FP, every width
    for (int funct3 = 0; funct3 < 8; funct3++) begin
      for (int repeat_index = 0; repeat_index < 64; repeat_index++) begin
        logic [31:0] word;
        word = $urandom();
        word[6:0] = repeat_index % 2 == 0 ? OPC_LOAD_FP : OPC_STORE_FP;
        word[14:12] = 3'(funct3);
        check_word(word);
        count++;
        if (dut_decoded.cls != CLASS_ILLEGAL) legal_count++;
      end
    end
    $display("float sweep: %0d words, %0d legal", count, legal_count);
  endtask

  // Every legal float instruction, and each one with an rm field in every
  // legal rounding mode, must have been generated
  task automatic check_float_coverage();
    string with_rm[] = '{
        "fadd.s",
        "fsub.s",
        "fmul.s",
        "fdiv.s",
        "fsqrt.s",
        "fcvt.w.s",
        "fcvt.wu.s",
        "fcvt.s.w",
        "fcvt.s.wu",
        "fmadd.s",
        "fmsub.s",
        "fnmsub.s",
        "fnmadd.s"
    };
    string without_rm[] = '{
        "fsgnj.s",
        "fsgnjn.s",
        "fsgnjx.s",
        "fmin.s",
        "fmax.s",
        "fle.s",
        "flt.s",
        "feq.s",
        "fclass.s"
    };
    int missing;
    missing = 0;
    foreach (with_rm[index]) begin
      foreach (RM_LEGAL[rm]) begin
        if (!float_seen.exists($sformatf("%s rm %0d", with_rm[index], RM_LEGAL[rm]))) begin
          fail($sformatf("%s with rm %0d never generated", with_rm[index], RM_LEGAL[rm]));
          missing++;
        end
      end
    end
    foreach (without_rm[index]) begin
      if (!float_seen.exists(without_rm[index])) begin
        fail($sformatf("%s never generated", without_rm[index]));
        missing++;
      end
    end
    $display("float coverage: %0d instructions, %0d names and modes seen, %0d missing",
             with_rm.size() + without_rm.size(), float_seen.size(), missing);
  endtask

  // Random words, steered towards real opcodes and funct7 values
  task automatic run_random(int count);
    localparam logic [6:0] OPCODES[18] = '{
        7'h07,
        7'h27,
        7'h43,
        7'h47,
        7'h4b,
        7'h4f,
        7'h53,
        7'h37,
        7'h17,
        7'h6f,
        7'h67,
        7'h63,
        7'h03,
        7'h23,
        7'h13,
        7'h33,
        7'h0f,
        7'h73
    };
    localparam logic [6:0] FUNCT7S[12] = '{
        7'h00,
        7'h20,
        7'h01,
        7'h40,
        7'h04,
        7'h0c,
        7'h2c,
        7'h10,
        7'h14,
        7'h50,
        7'h60,
        7'h70
    };
    localparam logic [31:0] SYSTEMS[4] = '{
        32'h0000_0073,
        32'h0010_0073,
        32'h3020_0073,
        32'h1050_0073
    };
    int legal_count;
    legal_count = 0;
    for (int iteration = 0; iteration < count; iteration++) begin
      logic [31:0] word;
      int          kind;
      word = $urandom();
      kind = $urandom_range(0, 9);
      if (kind < 7) word[6:0] = OPCODES[$urandom_range(0, $size(OPCODES)-1)];
      else if (kind == 7) word[1:0] = 2'b11;
      else if (kind == 8) word = SYSTEMS[$urandom_range(0, 3)] ^ (32'd1 << $urandom_range(7, 31));
      if (kind < 7 && $urandom_range(0, 1) == 1)
        word[31:25] = FUNCT7S[$urandom_range(0, $size(FUNCT7S)-1)];
      if (kind == 9) word = SYSTEMS[$urandom_range(0, 3)];
      if (word[1:0] != 2'b11) word[1:0] = 2'b11;
      check_word(word);
      if (dut_decoded.cls != CLASS_ILLEGAL) legal_count++;
    end
    $display("random: %0d words, %0d legal", count, legal_count);
  endtask

  initial begin
    string rvc_path;
    string base_path;
    string base32_path;
    string float32_path;
    int    random_count;
    errors = 0;
    checks = 0;
    build_patterns();
    if (!$value$plusargs("RVC=%s", rvc_path)) $fatal(1, "+RVC= missing");
    if (!$value$plusargs("BASE=%s", base_path)) $fatal(1, "+BASE= missing");
    if (!$value$plusargs("BASE32=%s", base32_path)) $fatal(1, "+BASE32= missing");
    if (!$value$plusargs("FLOAT32=%s", float32_path)) $fatal(1, "+FLOAT32= missing");
    if (!$value$plusargs("RANDOM=%d", random_count)) random_count = 100000;

    run_pairs(rvc_path, base_path);
    run_base(base32_path);
    run_base(float32_path);
    run_compressed_sweep();
    run_float_sweep();
    run_random(random_count);
    check_float_coverage();

    if (errors != 0) $fatal(1, "decoder test failed: %0d errors in %0d checks", errors, checks);
    $display("decoder test passed: %0d checks", checks);
    $finish;
  end

endmodule
