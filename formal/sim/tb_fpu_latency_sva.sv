// Random float-heavy code on the hart for the float latency checker
module tb_fpu_latency_sva;
  import ams_pkg::*;

  localparam int unsigned PROGRAM_WORDS = 2048;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed;
  int unsigned cycles;

  always #5 clk = !clk;

  // Random numbers from the run's seed
  function automatic int unsigned next_random(int unsigned range);
    return $urandom % range;
  endfunction

  // Instruction encodings
  function automatic logic [31:0] r_type(logic [6:0] funct7, logic [4:0] rs2, logic [4:0] rs1,
                                         logic [2:0] funct3, logic [4:0] rd, logic [6:0] opcode);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] i_type(logic [11:0] imm, logic [4:0] rs1, logic [2:0] funct3,
                                         logic [4:0] rd, logic [6:0] opcode);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  // Registers x1 to x29 are free, x30 belongs to the trap handler and x31
  // holds the DTCM base
  function automatic logic [4:0] any_rd();
    return 5'(1 + next_random(29));
  endfunction

  function automatic logic [4:0] any_rs();
    return 5'(next_random(31));
  endfunction

  // Legal rounding modes, dynamic included
  function automatic logic [2:0] any_rm();
    logic [2:0] modes[6] = '{3'd0, 3'd1, 3'd2, 3'd3, 3'd4, 3'd7};
    return modes[next_random(6)];
  endfunction

  function automatic logic [31:0] float_op();
    logic [4:0] rd;
    logic [4:0] rs1;
    logic [4:0] rs2;
    rd  = any_rd();
    rs1 = any_rs();
    rs2 = any_rs();
    unique case (next_random(12))
      0: return r_type(7'b0000000, rs2, rs1, any_rm(), rd, 7'b1010011);  // fadd.s
      1: return r_type(7'b0000100, rs2, rs1, any_rm(), rd, 7'b1010011);  // fsub.s
      2: return r_type(7'b0001000, rs2, rs1, any_rm(), rd, 7'b1010011);  // fmul.s
      3: return r_type(7'b0010000, rs2, rs1, 3'(next_random(3)), rd, 7'b1010011);  // fsgnj*
      4: return r_type(7'b0010100, rs2, rs1, 3'(next_random(2)), rd, 7'b1010011);  // fmin, fmax
      5: return r_type(7'b1010000, rs2, rs1, 3'(next_random(3)), rd, 7'b1010011);  // compares
      6: return r_type(7'b1110000, 5'd0, rs1, 3'b001, rd, 7'b1010011);  // fclass.s
      7: return r_type(7'b1100000, 5'(next_random(2)), rs1, any_rm(), rd, 7'b1010011);  // fcvt.w
      8: return r_type(7'b1101000, 5'(next_random(2)), rs1, any_rm(), rd, 7'b1010011);  // fcvt.s.w
      default: begin
        // fmadd.s, fmsub.s, fnmsub.s, fnmadd.s
        logic [6:0] opcodes[4] = '{7'b1000011, 7'b1000111, 7'b1001011, 7'b1001111};
        return {any_rs(), 2'b00, rs2, rs1, any_rm(), rd, opcodes[next_random(4)]};
      end
    endcase
  endfunction

  function automatic logic [31:0] any_instruction();
    int unsigned pick;
    pick = next_random(100);
    if (pick < 45) return float_op();
    if (pick < 49) begin
      // fdiv.s, fsqrt.s
      if (next_random(2) == 0) return r_type(7'b0001100, any_rs(), any_rs(), any_rm(), any_rd(),
                                             7'b1010011);
      return r_type(7'b0101100, 5'd0, any_rs(), any_rm(), any_rd(), 7'b1010011);
    end
    if (pick < 67) return i_type(12'(next_random(4096)), any_rs(), 3'b000, any_rd(), 7'b0010011);
    if (pick < 75) begin
      // beq or bne, 8 to 16 bytes ahead
      logic [12:0] offset;
      offset = 13'(8 + 4 * next_random(3));
      return {offset[12], offset[10:5], any_rs(), any_rs(), 3'(next_random(2)), offset[4:1],
              offset[11], 7'b1100011};
    end
    // lw, misaligned in one of two, so that a float op behind it is flushed in WB
    if (pick < 82) return i_type(12'(4 * next_random(512) + 2 * (next_random(2) == 0)), 5'd31,
                                 3'b010, any_rd(), 7'b0000011);
    if (pick < 84) begin
      logic [11:0] offset;
      offset = 12'(4 * next_random(512));
      return {offset[11:5], any_rs(), 5'd31, 3'b010, offset[4:0], 7'b0100011};
    end
    if (pick < 87) return r_type(7'b0000001, any_rs(), any_rs(), 3'b000, any_rd(), 7'b0110011);
    if (pick < 88) return r_type(7'b0000001, any_rs(), any_rs(), 3'b100, any_rd(), 7'b0110011);
    if (pick < 89) return i_type(12'h001, any_rs(), 3'b001, 5'd0, 7'b1110011);  // csrw fflags
    if (pick < 92) return i_type(12'h001, 5'd0, 3'b001, 5'd0, 7'b1110011);  // csrw fflags, x0
    if (pick < 94) return i_type(12'h001, 5'd0, 3'b010, any_rd(), 7'b1110011);  // csrr fflags
    if (pick < 97) return i_type(12'h002, 5'(next_random(5)), 3'b101, 5'd0, 7'b1110011);  // frm
    return i_type(12'h003, any_rs(), 3'b001, 5'd0, 7'b1110011);  // csrw fcsr
  endfunction

  // Program: the trap handler steps over the trapping instruction, x31 holds
  // the DTCM base, and the last words jump back to the random code
  localparam int unsigned HANDLER_WORD = 5;
  localparam int unsigned CODE_WORD = 9;
  localparam int unsigned TAIL_WORDS = 5;

  logic [31:0] program_words[PROGRAM_WORDS];

  function automatic logic [31:0] jump_to(int unsigned from, int unsigned to);
    logic [20:0] offset;
    offset = 21'(4 * (int'(to) - int'(from)));
    return {offset[20], offset[10:1], offset[11], offset[19:12], 5'd0, 7'b1101111};
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    program_words[0] = {ITCM_BASE[31:12], 5'd31, 7'b0110111};  // lui x31, ITCM base
    program_words[1] = i_type(12'(4 * HANDLER_WORD), 5'd31, 3'b000, 5'd31, 7'b0010011);
    program_words[2] = i_type(12'h305, 5'd31, 3'b001, 5'd0, 7'b1110011);  // csrw mtvec, x31
    program_words[3] = {DTCM_BASE[31:12], 5'd31, 7'b0110111};  // lui x31, DTCM base
    program_words[4] = jump_to(4, CODE_WORD);
    program_words[5] = i_type(12'h341, 5'd0, 3'b010, 5'd30, 7'b1110011);  // csrr x30, mepc
    program_words[6] = i_type(12'd4, 5'd30, 3'b000, 5'd30, 7'b0010011);  // addi x30, x30, 4
    program_words[7] = i_type(12'h341, 5'd30, 3'b001, 5'd0, 7'b1110011);  // csrw mepc, x30
    program_words[8] = 32'h3020_0073;  // mret
    for (int unsigned word = CODE_WORD; word < PROGRAM_WORDS - TAIL_WORDS; word++) begin
      program_words[word] = any_instruction();
    end
    for (int unsigned word = PROGRAM_WORDS - TAIL_WORDS; word < PROGRAM_WORDS; word++) begin
      program_words[word] = jump_to(word, CODE_WORD);
    end
  end

  // Hart
  itcm_fetch_req_t             fetch_req;
  logic                        fetch_gnt;
  tcm_req_t                    itcm_data_req;
  tcm_req_t                    dtcm_data_req;
  logic                        dtcm_data_gnt;
  logic       [TCM_WORD_W-1:0] even_rdata;
  logic       [TCM_WORD_W-1:0] odd_rdata;
  logic       [TCM_WORD_W-1:0] dtcm_rdata;
  logic                        freeze;
  logic                        slot_hold;
  logic       [TCM_DATA_W-1:0] dtcm_data_q;

  ams_core u_core (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .tcm_ready_i          (1'b1),
      .freeze_i             (freeze),
      .boot_addr_i          (ITCM_BASE),
      .hart_id_i            ('0),
      .irq_i                ('0),
      .itcm_fetch_req_o     (fetch_req),
      .itcm_fetch_gnt_i     (fetch_gnt),
      .itcm_data_req_o      (itcm_data_req),
      .itcm_data_gnt_i      (itcm_data_req.req && !freeze),
      .itcm_even_rdata_i    (even_rdata),
      .itcm_odd_rdata_i     (odd_rdata),
      .itcm_snoop_i         ('0),
      .itcm_fetch_even_ecc_o(),
      .itcm_fetch_odd_ecc_o (),
      .itcm_data_ecc_o      (),
      .dtcm_data_req_o      (dtcm_data_req),
      .dtcm_data_gnt_i      (dtcm_data_gnt),
      .dtcm_rdata_i         (dtcm_rdata),
      .dtcm_snoop_i         ('0),
      .dtcm_data_ecc_o      (),
      .arb_slot_mode_o      (),
      .slot_count_i         ('0),
      .itcm_capture_i       ('0),
      .dtcm_capture_i       ('0),
      .itcm_capture_clear_o (),
      .dtcm_capture_clear_o (),
      .ecc_corrected_i      ('0),
      .slot_used_i          (1'b0),
      .itcm_slave_write_i   (1'b0),
      .slot_hold_o          (slot_hold),
      .dbg_halt_req_i       (1'b0),
      .dbg_resume_req_i     (1'b0),
      .dbg_halted_o         (),
      .dbg_havereset_o      (),
      .dbg_ackhavereset_i   (1'b0),
      .dbg_reg_req_i        (1'b0),
      .dbg_reg_we_i         (1'b0),
      .dbg_reg_regno_i      ('0),
      .dbg_reg_wdata_i      ('0),
      .dbg_reg_rdata_o      (),
      .dbg_reg_done_o       (),
      .dbg_reg_error_o      (),
      .periph_req_o         (),
      .periph_rsp_i         ('0),
      .periph_ack_o         (),
      .sleep_o              (),
      .ecc_uncorrectable_o  (),
      .commit_trace_o       (),
      .regfile_we_o         (),
      .regfile_waddr_o      (),
      .regfile_wdata_o      ()
  );

  // Arbiters outside a slot: data before fetch
  assign fetch_gnt = fetch_req.req && !itcm_data_req.req && !freeze;
  assign dtcm_data_gnt = dtcm_data_req.req && !freeze;

  // ITCM banks answer a cycle after the grant and hold their data
  logic [ITCM_BANK_AW-1:0] even_addr_q;
  logic [ITCM_BANK_AW-1:0] odd_addr_q;

  always_ff @(posedge clk) begin
    if (fetch_gnt && fetch_req.even_en) even_addr_q <= fetch_req.even_addr;
    if (fetch_gnt && fetch_req.odd_en) odd_addr_q <= fetch_req.odd_addr;
    if (dtcm_data_gnt) dtcm_data_q <= {$urandom, $urandom};
  end

  function automatic logic [63:0] packet(logic [ITCM_WORD_AW-1:0] index);
    int unsigned word;
    word = (2 * int'(index)) % PROGRAM_WORDS;
    return {program_words[word+1], program_words[word]};
  endfunction

  ams_secded_enc u_even_enc (
      .data_i(packet({even_addr_q, 1'b0})),
      .word_o(even_rdata)
  );

  ams_secded_enc u_odd_enc (
      .data_i(packet({odd_addr_q, 1'b1})),
      .word_o(odd_rdata)
  );

  ams_secded_enc u_dtcm_enc (
      .data_i(dtcm_data_q),
      .word_o(dtcm_rdata)
  );

  // Slot cycles in bursts, never in a hold
  int unsigned freeze_left;

  always_ff @(negedge clk) begin
    if (!rst_n) begin
      freeze_left <= 0;
    end else if (freeze_left > 0) begin
      freeze_left <= freeze_left - 1;
    end else if (next_random(100) < 6) begin
      freeze_left <= 1 + next_random(3);
    end
  end

  assign freeze = rst_n && freeze_left > 0 && !slot_hold;

  // What the run saw
  int unsigned commits;
  int unsigned iter_commits;
  int unsigned dropped;
  int unsigned dropped_in_wb;
  int unsigned frozen_in_flight;
  logic        moving;
  logic        in_flight;

  assign moving = u_core.u_fpu_latency_checker.moving_i;
  assign in_flight = u_core.u_fpu_latency_checker.op_q[1].valid
      || u_core.u_fpu_latency_checker.op_q[2].valid || u_core.u_fpu_latency_checker.op_q[3].valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commits          <= 0;
      iter_commits     <= 0;
      dropped          <= 0;
      dropped_in_wb    <= 0;
      frozen_in_flight <= 0;
    end else begin
      if (moving && u_core.u_fpu_latency_checker.op_q[3].valid) begin
        if (u_core.u_fpu_latency_checker.retire_i[u_core.u_fpu_latency_checker.op_q[3].pipe]) begin
          commits <= commits + 1;
        end
        if (u_core.u_fpu_latency_checker.op_q[3].dropped) begin
          dropped <= dropped + 1;
        end else if (!u_core.u_fpu_latency_checker.retire_i[u_core.u_fpu_latency_checker.op_q[3].pipe]) begin
          dropped_in_wb <= dropped_in_wb + 1;
        end
      end
      if (u_core.u_fpu_latency_checker.iter_commit && u_core.u_fpu_latency_checker.iter_float_q) begin
        iter_commits <= iter_commits + 1;
      end
      if (!moving && in_flight) frozen_in_flight <= frozen_in_flight + 1;
    end
  end

  initial begin
    int unsigned wanted;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (cycles) @(negedge clk);

    $display("float ops committed %0d, dropped before WB %0d, in WB %0d", commits, dropped,
             dropped_in_wb);
    $display("fdiv.s and fsqrt.s committed %0d", iter_commits);
    $display("frozen cycles with a float op in flight %0d", frozen_in_flight);

    // Every kind of event must have occurred for the run to count
    wanted = cycles / 2000;
    if (wanted == 0) wanted = 1;
    if (commits >= wanted && dropped >= wanted && dropped_in_wb >= wanted && iter_commits >= wanted
        && frozen_in_flight >= wanted) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed: stimulus too thin");
    end
    $finish;
  end

endmodule
