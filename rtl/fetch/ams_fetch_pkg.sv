// Types and helpers private to the fetch unit
package ams_fetch_pkg;

  import ams_pkg::*;

  // Packet address, byte address bits 31:3
  localparam int unsigned PACKET_AW = 32 - TCM_BYTE_OFFSET_W;
  localparam int unsigned HALFWORD_W = 16;

  // IF3 window, the carried halfword and two packets
  localparam int unsigned WINDOW_HW = 1 + 2 * PACKET_SLOTS;

  typedef logic [PACKET_AW-1:0] packet_addr_t;
  typedef logic [PACKET_SLOTS-1:0] hw_mask_t;

  // BTIC line
  localparam int unsigned BTIC_HW = 8;
  localparam int unsigned BTIC_COUNT_W = 4;
  localparam int unsigned BTIC_PACKETS = 3;
  localparam int unsigned BTIC_FILLS = 4;

  // One packet in the fetch queue
  typedef struct packed {
    packet_addr_t          addr;
    logic [TCM_DATA_W-1:0] data;
    hw_mask_t              hw_valid;      // halfword belongs to the stream and is not taken yet
    hw_mask_t              hw_is32;       // a 32-bit instruction starts here
    hw_mask_t              hw_taken;      // last halfword of the predicted-taken transfer
    hw_mask_t              hw_fault;      // instruction access fault
    hw_mask_t              hw_fault_ecc;  // the fault is an uncorrectable error
    logic                  btic_hit;      // the transfer in this packet hit the BTIC
    logic                  hold;          // BTIC packet waiting for the rest of its halfwords
    logic                  odd;           // its first halfword starts a stream with an odd target
  } fetch_packet_t;

  // One packet lane of IF1 to IF3
  typedef struct packed {
    logic         live;     // belongs to the current stream
    logic         read;     // read from ITCM, so it gets an ECC check
    logic         fault;    // outside ITCM or in an odd stream, not read
    logic         odd;      // first packet of a stream with an odd target
    logic         merge;    // completes the held packet at the queue tail
    logic         collect;  // its halfwords go to the open BTIC fill
    packet_addr_t addr;
  } fetch_lane_t;

  // Stream halfwords held by a BTIC entry or a pending fill, from the target on
  typedef struct packed {
    logic [BTIC_HW-1:0][HALFWORD_W-1:0] hw;
    logic [BTIC_HW-1:0]                 is32;
    logic [BTIC_HW-1:0]                 taken;
    logic [BTIC_HW-1:0]                 fault;
    logic [BTIC_HW-1:0]                 fault_ecc;
    logic [BTIC_COUNT_W-1:0]            count;            // halfwords held
    logic                               transfer;         // holds a predicted-taken transfer
    logic [31:1]                        transfer_target;
  } btic_line_t;

  // What a hit hands to IF1 and the queue
  typedef struct packed {
    fetch_packet_t [BTIC_PACKETS-1:0] packet;
    logic [1:0] packet_cnt;
    logic transfer;  // register a redirect to transfer_target
    logic [31:1] transfer_target;
    logic [31:1] next;  // first halfword not supplied
    logic merge;  // the last packet waits for the rest
    logic lead;  // the last halfword begins a 32-bit instruction
    logic [HALFWORD_W-1:0] lead_hw;
  } btic_supply_t;

  // Notices from the back end
  typedef struct packed {
    logic commit;   // a predicted-taken transfer that missed commits
    logic discard;  // back end redirect
    logic flush;    // fence.i or a store into ITCM commits
  } btic_notice_t;

  // Static prediction of one instruction
  typedef struct packed {
    logic        taken;
    logic [31:0] offset;
  } fetch_prediction_t;

  // Static rule. A 16-bit form only looks at instr[15:0].
  function automatic fetch_prediction_t static_prediction(logic [31:0] instr);
    fetch_prediction_t prediction;
    prediction = '0;
    if (instr[1:0] == 2'b11) begin
      if (instr[6:0] == 7'b1101111) begin
        prediction.taken  = 1'b1;
        prediction.offset = {{12{instr[31]}}, instr[19:12], instr[20], instr[30:21], 1'b0};
      end else if (instr[6:0] == 7'b1100011 && instr[14:13] != 2'b01) begin
        prediction.taken  = instr[31];
        prediction.offset = {{20{instr[31]}}, instr[7], instr[30:25], instr[11:8], 1'b0};
      end
    end else if (instr[1:0] == 2'b01) begin
      if (instr[14:13] == 2'b01) begin
        // c.jal (001) and c.j (101)
        prediction.taken = 1'b1;
        prediction.offset = {
          {21{instr[12]}},
          instr[8],
          instr[10:9],
          instr[6],
          instr[7],
          instr[2],
          instr[11],
          instr[5:3],
          1'b0
        };
      end else if (instr[15:14] == 2'b11) begin
        // c.beqz and c.bnez
        prediction.taken = instr[12];
        prediction.offset = {{24{instr[12]}}, instr[6:5], instr[2], instr[11:10], instr[4:3], 1'b0};
      end
    end
    return prediction;
  endfunction

endpackage
