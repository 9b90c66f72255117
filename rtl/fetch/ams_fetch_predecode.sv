// IF3 lookahead decoder. It finds the instruction boundaries in up to two
// packets, from the target halfword of a new stream or the halfword carried
// from the previous packet, and applies the static rule to each instruction.
// The first predicted-taken transfer wins, and the halfwords after it are
// dropped. Its target, from its own adder, becomes the redirect.
module ams_fetch_predecode
  import ams_pkg::*;
  import ams_fetch_pkg::*;
(
    input packet_addr_t addr_i,  // older packet
    input logic [1:0][TCM_DATA_W-1:0] data_i,  // [0] older, [1] younger
    input logic [1:0] present_i,
    input logic [1:0] fault_i,
    input logic first_i,  // older packet starts a stream
    input logic [1:0] start_hw_i,  // target halfword of a new stream
    input logic carry_valid_i,  // older halfword 0 ends a 32-bit instruction
    input logic lead_i,  // a new stream's first halfword ends a 32-bit instruction
    input logic [HALFWORD_W-1:0] carry_hw_i,  // lower half for either
    output hw_mask_t [1:0] hw_valid_o,
    output hw_mask_t [1:0] hw_is32_o,
    output hw_mask_t [1:0] hw_taken_o,
    output logic redirect_o,
    output logic [31:1] target_o,
    output logic carry_valid_o,
    output logic [HALFWORD_W-1:0] carry_hw_o
);

  localparam int unsigned LAST_OLDER = PACKET_SLOTS;
  localparam int unsigned LAST_YOUNGER = 2 * PACKET_SLOTS;

  // Window position 0 is the carried halfword, 1 to 4 the older packet and
  // 5 to 8 the younger one.
  logic         [WINDOW_HW-1:0][HALFWORD_W-1:0] window_hw;
  logic         [WINDOW_HW-1:0]                 window_present;
  logic         [WINDOW_HW-1:0]                 window_seen;
  logic         [WINDOW_HW-1:0]                 window_fault;
  logic         [WINDOW_HW-1:0]                 window_is32;
  logic         [WINDOW_HW-1:0]                 window_start;
  logic         [WINDOW_HW-1:0][          31:0] window_pc;
  logic         [WINDOW_HW-1:0]                 window_taken;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [WINDOW_HW-1:0][          31:0] window_target;
  /* verilator lint_on UNUSEDSIGNAL */
  packet_addr_t                                 addr_next;
  packet_addr_t                                 addr_prev;

  assign addr_next = addr_i + 1'b1;
  assign addr_prev = addr_i - 1'b1;

  // Halfwords, presence and pc
  always_comb begin
    window_hw[0]      = carry_hw_i;
    window_present[0] = carry_valid_i && !first_i && present_i[0];
    window_fault[0]   = 1'b0;
    window_pc[0]      = {addr_prev, 2'd3, 1'b0};
    for (int unsigned k = 0; k < PACKET_SLOTS; k++) begin
      window_hw[1+k]                   = data_i[0][HALFWORD_W*k+:HALFWORD_W];
      window_present[1+k]              = present_i[0] && (!first_i || k >= start_hw_i);
      window_fault[1+k]                = fault_i[0];
      window_pc[1+k]                   = {addr_i, k[1:0], 1'b0};
      window_hw[1+PACKET_SLOTS+k]      = data_i[1][HALFWORD_W*k+:HALFWORD_W];
      window_present[1+PACKET_SLOTS+k] = present_i[1];
      window_fault[1+PACKET_SLOTS+k]   = fault_i[1];
      window_pc[1+PACKET_SLOTS+k]      = {addr_next, k[1:0], 1'b0};
    end
  end

  // A stream that goes on from a BTIC hit may begin with the upper half of
  // an instruction whose lower half the hit supplied. That halfword is seen
  // by the decoder but does not belong to the stream here.
  always_comb begin
    window_seen = window_present;
    if (first_i && lead_i && present_i[0]) begin
      window_seen[4'(start_hw_i)] = 1'b1;
    end
  end

  // Boundaries. A faulted packet is cut into 16-bit pieces.
  always_comb begin
    for (int unsigned i = 0; i < WINDOW_HW; i++) begin
      window_is32[i] = (i == 0) || (window_hw[i][1:0] == 2'b11 && !window_fault[i]);
    end
  end

  always_comb begin
    logic upper;
    upper = 1'b0;
    for (int unsigned i = 0; i < WINDOW_HW; i++) begin
      window_start[i] = window_seen[i] && !upper;
      upper           = window_start[i] && window_is32[i];
    end
  end

  // Static rule and target adder per position
  always_comb begin
    fetch_prediction_t        prediction;
    logic              [31:0] instr;
    logic                     complete;
    logic                     clean;
    for (int unsigned i = 0; i < WINDOW_HW; i++) begin
      if (i + 1 < WINDOW_HW) begin
        instr    = {window_hw[i+1], window_hw[i]};
        complete = !window_is32[i] || window_seen[i+1];
        clean    = !window_fault[i] && !(window_is32[i] && window_fault[i+1]);
      end else begin
        instr    = {16'h0000, window_hw[i]};
        complete = !window_is32[i];
        clean    = !window_fault[i];
      end
      prediction       = static_prediction(instr);
      window_taken[i]  = window_start[i] && complete && clean && prediction.taken;
      window_target[i] = window_pc[i] + prediction.offset;
    end
  end

  // First predicted-taken transfer
  logic                         taken_any;
  logic [$clog2(WINDOW_HW)-1:0] taken_pos;
  logic [$clog2(WINDOW_HW)-1:0] taken_end;

  always_comb begin
    taken_any = 1'b0;
    taken_pos = '0;
    for (int i = WINDOW_HW - 1; i >= 0; i--) begin
      if (window_taken[i]) begin
        taken_any = 1'b1;
        taken_pos = i[$clog2(WINDOW_HW)-1:0];
      end
    end
    taken_end = taken_pos + {{($clog2(WINDOW_HW) - 1) {1'b0}}, window_is32[taken_pos]};
  end

  assign redirect_o = taken_any;

  // Bit 0 of a target is always zero
  always_comb begin
    target_o = '0;
    for (int unsigned i = 0; i < WINDOW_HW; i++) begin
      if (taken_pos == $clog2(WINDOW_HW)'(i)) target_o = window_target[i][31:1];
    end
  end

  // Packet masks
  always_comb begin
    for (int unsigned l = 0; l < 2; l++) begin
      for (int unsigned k = 0; k < PACKET_SLOTS; k++) begin
        logic [$clog2(WINDOW_HW)-1:0] position;
        position = $clog2(WINDOW_HW)'(1 + PACKET_SLOTS * l + k);
        hw_valid_o[l][k] = window_present[position] && (!taken_any || position <= taken_end);
        hw_is32_o[l][k] = window_start[position] && window_is32[position];
        hw_taken_o[l][k] = taken_any && position == taken_end;
      end
    end
  end

  // Boundary carried into the next packet of the stream
  always_comb begin
    if (present_i[1]) begin
      carry_valid_o = window_start[LAST_YOUNGER] && window_is32[LAST_YOUNGER];
      carry_hw_o    = window_hw[LAST_YOUNGER];
    end else begin
      carry_valid_o = window_start[LAST_OLDER] && window_is32[LAST_OLDER];
      carry_hw_o    = window_hw[LAST_OLDER];
    end
  end

endmodule
