// Reference functions of the fetch testbench: SECDED code, static rule, generator
package tb_fetch_pkg;

  // ---------------------------------------------------------------------------
  // Random numbers (xorshift64*), the same sequence in every simulator
  // ---------------------------------------------------------------------------

  class tb_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 64'h1;
    endfunction

    function int unsigned next();
      longint unsigned product;
      state   = state ^ (state >> 12);
      state   = state ^ (state << 25);
      state   = state ^ (state >> 27);
      product = state * 64'h2545_F491_4F6C_DD1D;
      return product[63:32];
    endfunction

    // Uniform in 0 to bound - 1
    function int unsigned below(int unsigned bound);
      return next() % bound;
    endfunction

    // True with the given chance in percent
    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function bit chance_per_mille(int unsigned per_mille);
      return below(1000) < per_mille;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // SECDED (72,64): data bit i has the i-th weight-3 column in ascending order,
  // then the first eight weight-5 columns. Check bit j covers the data bits
  // whose column has bit j set.
  // ---------------------------------------------------------------------------

  function automatic int popcount8(int unsigned value);
    int count = 0;
    for (int b = 0; b < 8; b++) count += (value >> b) & 1;
    return count;
  endfunction

  function automatic void secded_columns(output logic [7:0] columns[64]);
    int index = 0;
    for (int value = 0; value < 256; value++) begin
      if (popcount8(value) == 3) begin
        columns[index] = value[7:0];
        index++;
      end
    end
    for (int value = 0; value < 256 && index < 64; value++) begin
      if (popcount8(value) == 5) begin
        columns[index] = value[7:0];
        index++;
      end
    end
  endfunction

  function automatic logic [7:0] secded_check(logic [63:0] data);
    logic [7:0] columns[64];
    logic [7:0] check = '0;
    secded_columns(columns);
    for (int i = 0; i < 64; i++) begin
      if (data[i]) check ^= columns[i];
    end
    return check;
  endfunction

  function automatic logic [71:0] secded_encode(logic [63:0] data);
    return {secded_check(data), data};
  endfunction

  function automatic logic [7:0] secded_syndrome(logic [71:0] word);
    return secded_check(word[63:0]) ^ word[71:64];
  endfunction

  // ---------------------------------------------------------------------------
  // Immediate scatter tables: entry b is the immediate bit held in
  // instruction bit b, or -1
  // ---------------------------------------------------------------------------

  typedef int imm_map_t[32];

  function automatic imm_map_t map_jal();
    imm_map_t map;
    foreach (map[b]) map[b] = -1;
    map[31] = 20;
    for (int b = 21; b <= 30; b++) map[b] = b - 20;
    map[20] = 11;
    for (int b = 12; b <= 19; b++) map[b] = b;
    return map;
  endfunction

  function automatic imm_map_t map_branch();
    imm_map_t map;
    foreach (map[b]) map[b] = -1;
    map[31] = 12;
    for (int b = 25; b <= 30; b++) map[b] = b - 20;
    for (int b = 8; b <= 11; b++) map[b] = b - 7;
    map[7] = 11;
    return map;
  endfunction

  function automatic imm_map_t map_cj();
    imm_map_t map;
    foreach (map[b]) map[b] = -1;
    map[12] = 11;
    map[11] = 4;
    map[10] = 9;
    map[9]  = 8;
    map[8]  = 10;
    map[7]  = 6;
    map[6]  = 7;
    map[5]  = 3;
    map[4]  = 2;
    map[3]  = 1;
    map[2]  = 5;
    return map;
  endfunction

  function automatic imm_map_t map_cb();
    imm_map_t map;
    foreach (map[b]) map[b] = -1;
    map[12] = 8;
    map[11] = 4;
    map[10] = 3;
    map[6]  = 7;
    map[5]  = 6;
    map[4]  = 2;
    map[3]  = 1;
    map[2]  = 5;
    return map;
  endfunction

  function automatic int gather(logic [31:0] instr, imm_map_t map, int sign_bit);
    logic [31:0] imm = '0;
    for (int b = 0; b < 32; b++) begin
      if (map[b] >= 0) imm[map[b]] = instr[b];
    end
    for (int b = sign_bit + 1; b < 32; b++) imm[b] = imm[sign_bit];
    return int'(imm);
  endfunction

  function automatic logic [31:0] scatter(logic [31:0] instr, imm_map_t map, int offset);
    logic [31:0] imm = offset;
    for (int b = 0; b < 32; b++) begin
      if (map[b] >= 0) instr[b] = imm[map[b]];
    end
    return instr;
  endfunction

  // Static rule: jal, c.j, c.jal and backward conditional branches are taken
  function automatic void predict(input logic [31:0] instr, output bit taken, output int offset);
    bit [2:0] funct3;
    taken  = 0;
    offset = 0;
    if (instr[1:0] == 2'b11) begin
      funct3 = instr[14:12];
      case (instr[6:0])
        7'h6F: begin
          taken  = 1;
          offset = gather(instr, map_jal(), 20);
        end
        7'h63: begin
          if (funct3 inside {3'd0, 3'd1, 3'd4, 3'd5, 3'd6, 3'd7}) begin
            offset = gather(instr, map_branch(), 12);
            taken  = offset < 0;
          end
        end
        default: ;
      endcase
    end else begin
      funct3 = instr[15:13];
      if (instr[1:0] == 2'b01) begin
        if (funct3 == 3'd1 || funct3 == 3'd5) begin
          taken  = 1;
          offset = gather({16'h0, instr[15:0]}, map_cj(), 11);
        end else if (funct3 == 3'd6 || funct3 == 3'd7) begin
          offset = gather({16'h0, instr[15:0]}, map_cb(), 8);
          taken  = offset < 0;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Program generator
  // ---------------------------------------------------------------------------

  // Even offset in [-range, range)
  function automatic int random_offset(tb_random rng, int range);
    int value;
    value = int'(rng.below(2 * range)) - range;
    return value & ~1;
  endfunction

  function automatic logic [15:0] plain16(tb_random rng);
    logic [15:0] instr = rng.next();
    case (rng.below(
        3
    ))
      0: instr[1:0] = 2'b00;
      1: begin
        instr[1:0] = 2'b01;
        // c.addi, c.li, c.lui and the ALU group, never a transfer
        case (rng.below(
            4
        ))
          0: instr[15:13] = 3'd0;
          1: instr[15:13] = 3'd2;
          2: instr[15:13] = 3'd3;
          default: instr[15:13] = 3'd4;
        endcase
      end
      default: instr[1:0] = 2'b10;
    endcase
    return instr;
  endfunction

  function automatic logic [31:0] plain32(tb_random rng);
    logic [31:0] instr = rng.next();
    instr[1:0] = 2'b11;
    while (instr[6:2] == 5'b11011 || instr[6:2] == 5'b11000) begin
      instr[6:2] = rng.next();
    end
    return instr;
  endfunction

  // One instruction; the size is returned in halfwords
  function automatic int random_instr(tb_random rng, output logic [31:0] instr);
    int unsigned pick = rng.below(100);
    int offset;
    if (pick < 36) begin
      instr = {16'h0, plain16(rng)};
      return 1;
    end else if (pick < 70) begin
      instr = plain32(rng);
      return 2;
    end else if (pick < 75) begin
      // jal, mostly short, sometimes far outside ITCM
      offset = rng.chance(10) ? random_offset(rng, 1 << 20) : random_offset(rng, 1024);
      instr = scatter({rng.next()} & 32'hFFFF_F000 | 32'h0000_006F, map_jal(), offset);
      instr[11:7] = rng.below(32);
      return 2;
    end else if (pick < 83) begin
      offset = random_offset(rng, 1024);
      instr = rng.next();
      instr[6:0] = 7'h63;
      case (rng.below(
          6
      ))
        0: instr[14:12] = 3'd0;
        1: instr[14:12] = 3'd1;
        2: instr[14:12] = 3'd4;
        3: instr[14:12] = 3'd5;
        4: instr[14:12] = 3'd6;
        default: instr[14:12] = 3'd7;
      endcase
      instr = scatter(instr, map_branch(), offset);
      return 2;
    end else if (pick < 86) begin
      // jalr, never predicted
      instr = rng.next();
      instr[6:0] = 7'h67;
      instr[14:12] = 3'd0;
      return 2;
    end else if (pick < 92) begin
      // c.j or c.jal
      offset = random_offset(rng, 1024);
      instr  = {16'h0, 3'd5, 11'h0, 2'b01};
      if (rng.chance(40)) instr[15:13] = 3'd1;
      instr = scatter(instr, map_cj(), offset);
      return 1;
    end else begin
      // c.beqz or c.bnez
      offset = random_offset(rng, 256);
      instr  = {16'h0, 3'd6, 11'h0, 2'b01};
      if (rng.chance(50)) instr[15:13] = 3'd7;
      instr[9:7] = rng.below(8);
      instr = scatter(instr, map_cb(), offset);
      return 1;
    end
  endfunction

endpackage
