// Aligner. It offers the two oldest instructions from the two head packets
// of the queue, joining a 32-bit instruction whose halves lie in both. For
// each issue count the back end can answer (none, one or two) it clears the
// halfwords taken and names the head packets that run empty. The queue picks
// among the three with the issue count, which comes late in the cycle. Faults
// are kept per halfword, because a BTIC hit and a later read may fill one
// packet.
module ams_fetch_aligner
  import ams_pkg::*;
  import ams_fetch_pkg::*;
(
    input  fetch_packet_t [1:0]      head_i,
    input  logic          [1:0]      head_valid_i,
    output fetch_instr_t  [1:0]      instr_o,
    // Indexed by the issue count
    output hw_mask_t      [2:0][1:0] head_hw_valid_o,
    output logic          [2:0][1:0] pop_cnt_o
);

  localparam int unsigned ALIGN_HW = 2 * PACKET_SLOTS;
  localparam int unsigned POS_W = $clog2(ALIGN_HW);

  // Halfword view of both head packets
  logic [ALIGN_HW-1:0][HALFWORD_W-1:0] align_hw;
  logic [ALIGN_HW-1:0]                 align_valid;
  logic [ALIGN_HW-1:0]                 align_is32;
  logic [ALIGN_HW-1:0]                 align_taken;
  logic [ALIGN_HW-1:0]                 align_fault;
  logic [ALIGN_HW-1:0]                 align_fault_ecc;

  always_comb begin
    for (int unsigned k = 0; k < ALIGN_HW; k++) begin
      align_hw[k] = head_i[k/PACKET_SLOTS].data[HALFWORD_W*(k%PACKET_SLOTS)+:HALFWORD_W];
      align_valid[k] = head_valid_i[k/PACKET_SLOTS] && head_i[k/PACKET_SLOTS].hw_valid[k%PACKET_SLOTS];
      align_is32[k] = head_i[k/PACKET_SLOTS].hw_is32[k%PACKET_SLOTS];
      align_taken[k] = head_i[k/PACKET_SLOTS].hw_taken[k%PACKET_SLOTS];
      align_fault[k] = head_i[k/PACKET_SLOTS].hw_fault[k%PACKET_SLOTS];
      align_fault_ecc[k] = head_i[k/PACKET_SLOTS].hw_fault_ecc[k%PACKET_SLOTS];
    end
  end

  // Instruction positions
  logic [1:0][POS_W-1:0] pos_start;
  logic [1:0][POS_W-1:0] pos_end;
  logic [1:0]            slot_valid;

  always_comb begin
    pos_start[0] = POS_W'(PACKET_SLOTS - 1);
    for (int k = PACKET_SLOTS - 1; k >= 0; k--) begin
      if (head_i[0].hw_valid[k]) begin
        pos_start[0] = POS_W'(k);
      end
    end
    pos_end[0] = pos_start[0] + POS_W'(align_is32[pos_start[0]]);
    slot_valid[0] = align_valid[pos_start[0]] && align_valid[pos_end[0]];

    pos_start[1] = pos_end[0] + 1'b1;
    pos_end[1] = pos_start[1] + POS_W'(align_is32[pos_start[1]]);
    slot_valid[1] = slot_valid[0] && !align_taken[pos_end[0]] && align_valid[pos_start[1]]
                    && align_valid[pos_end[1]];
  end

  // Offered instructions
  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      logic start_fault;
      logic start_fault_ecc;
      logic end_fault;
      logic end_fault_ecc;
      start_fault      = align_fault[pos_start[s]];
      start_fault_ecc  = align_fault_ecc[pos_start[s]];
      end_fault        = align_fault[pos_end[s]];
      end_fault_ecc    = align_fault_ecc[pos_end[s]];

      instr_o[s].valid = slot_valid[s];
      instr_o[s].pc    = {head_i[pos_start[s][POS_W-1]].addr, pos_start[s][POS_W-2:0], 1'b0};
      if (align_is32[pos_start[s]]) begin
        instr_o[s].instr = {align_hw[pos_end[s]], align_hw[pos_start[s]]};
      end else begin
        instr_o[s].instr = {16'h0000, align_hw[pos_start[s]]};
      end
      instr_o[s].compressed  = !align_is32[pos_start[s]];
      instr_o[s].pred_taken  = align_taken[pos_end[s]];
      instr_o[s].btic_hit    = align_taken[pos_end[s]] && head_i[pos_end[s][POS_W-1]].btic_hit;
      instr_o[s].fault       = start_fault || end_fault;
      instr_o[s].fault_upper = !start_fault && end_fault;
      instr_o[s].fault_ecc   = start_fault ? start_fault_ecc : end_fault_ecc;
    end
    // The first instruction of an odd stream keeps bit 0 of its target for mtval
    instr_o[0].pc[0] = head_i[0].odd;
  end

  // Halfwords taken for each issue count
  logic [2:0][ALIGN_HW-1:0] taken_hw;

  always_comb begin
    for (int unsigned k = 0; k < ALIGN_HW; k++) begin
      taken_hw[0][k] = 1'b0;
      taken_hw[1][k] = k >= pos_start[0] && k <= pos_end[0];
      taken_hw[2][k] = taken_hw[1][k] || (k >= pos_start[1] && k <= pos_end[1]);
    end
    for (int unsigned c = 0; c < 3; c++) begin
      head_hw_valid_o[c][0] = head_i[0].hw_valid & ~taken_hw[c][PACKET_SLOTS-1:0];
      head_hw_valid_o[c][1] = head_i[1].hw_valid & ~taken_hw[c][ALIGN_HW-1:PACKET_SLOTS];
      // A held packet stays until the rest of its halfwords are merged in
      pop_cnt_o[c] = 2'd0;
      if (head_valid_i[0] && head_hw_valid_o[c][0] == '0 && !head_i[0].hold) begin
        pop_cnt_o[c] = (head_valid_i[1] && head_hw_valid_o[c][1] == '0 && !head_i[1].hold) ?
            2'd2 : 2'd1;
      end
    end
  end

endmodule
