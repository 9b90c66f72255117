// Types and helpers of the AXI4 slave port
package ams_axi_slave_pkg;

  import ams_pkg::*;

  // AXI encodings
  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  localparam logic [2:0] AXI_SIZE_MAX = 3'd3;  // 8 bytes, the data bus width
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_BEATS_W = AXI_LEN_W + 1;
  localparam int unsigned AXI_STRB_W = TCM_WORD_BYTES;

  // A burst never crosses a 4 KiB page, so only the page offset counts
  localparam int unsigned AXI_PAGE_W = 12;

  typedef enum logic [1:0] {
    TARGET_NONE = 2'd0,
    TARGET_ITCM = 2'd1,
    TARGET_DTCM = 2'd2
  } target_e;

  // Step of a write beat
  typedef enum logic [1:0] {
    BEAT_ISSUE = 2'd0,
    BEAT_READ  = 2'd1,
    BEAT_WRITE = 2'd2
  } beat_state_e;

  // Position of a channel inside its open burst
  typedef struct packed {
    logic [31:0]           addr;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [AXI_PAGE_W-1:0] wrap_mask;
  } burst_t;

  // One TCM word access of a channel
  typedef struct packed {
    logic                   req;
    logic                   dtcm;
    logic                   we;
    logic [TCM_WORD_AW-1:0] addr;
    logic [TCM_WORD_W-1:0]  wdata;
  } beat_req_t;

  function automatic target_e decode_target(logic [31:0] addr);
    if (in_itcm(addr)) begin
      return TARGET_ITCM;
    end
    if (in_dtcm(addr)) begin
      return TARGET_DTCM;
    end
    return TARGET_NONE;
  endfunction

  // Word address inside the TCM, ITCM bit 0 selects the bank
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TCM_WORD_AW-1:0] word_addr(logic [31:0] addr, logic dtcm);
    if (dtcm) begin
      return TCM_WORD_AW'(addr[DTCM_WORD_AW+TCM_BYTE_OFFSET_W-1:TCM_BYTE_OFFSET_W]);
    end
    return addr[ITCM_WORD_AW+TCM_BYTE_OFFSET_W-1:TCM_BYTE_OFFSET_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Sizes above the bus width are treated as 8 bytes
  function automatic logic [2:0] clamp_size(logic [2:0] size);
    return (size > AXI_SIZE_MAX) ? AXI_SIZE_MAX : size;
  endfunction

  // Byte mask of a wrapping burst, (len + 1) << size less one. A wrapping
  // burst has 2, 4, 8 or 16 beats, so the low four bits of len suffice.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AXI_PAGE_W-1:0] wrap_mask(logic [AXI_LEN_W-1:0] len, logic [2:0] size);
    logic [AXI_PAGE_W-1:0] beat_mask;
    beat_mask = ~(AXI_PAGE_W'('1) << size);
    return (AXI_PAGE_W'(len[3:0]) << size) | beat_mask;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic burst_t burst_start(logic [31:0] addr, logic [AXI_LEN_W-1:0] len,
                                         logic [2:0] size, logic [1:0] burst);
    burst_t start;
    start.addr      = addr;
    start.size      = clamp_size(size);
    start.burst     = burst;
    start.wrap_mask = wrap_mask(len, start.size);
    // A wrapping burst of a length AXI does not allow runs as INCR, because
    // the mask above would otherwise revisit some words and skip others
    if ((burst == AXI_BURST_WRAP) && (len != 8'd1) && (len != 8'd3) && (len != 8'd7)
        && (len != 8'd15)) begin
      start.burst = AXI_BURST_INCR;
    end
    return start;
  endfunction

  // DECERR over SLVERR over OKAY, which is the numeric order
  function automatic logic [1:0] resp_worst(logic [1:0] a, logic [1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [TCM_DATA_W-1:0] merge_bytes(logic [TCM_DATA_W-1:0] old_data,
                                                        logic [TCM_DATA_W-1:0] new_data,
                                                        logic [AXI_STRB_W-1:0] strb);
    logic [TCM_DATA_W-1:0] merged;
    for (int unsigned b = 0; b < AXI_STRB_W; b++) begin
      merged[8*b+:8] = strb[b] ? new_data[8*b+:8] : old_data[8*b+:8];
    end
    return merged;
  endfunction

endpackage
