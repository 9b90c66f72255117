// IF1 picks the next read address, looks a lookahead target up in the BTIC
// and requests the ITCM. A back end redirect wins, then the lookup's hit or
// miss, then the stored address. A read goes out only when the queue, IF2 and
// IF3 have room for what it brings.
module ams_fetch_if1
  import ams_pkg::*;
  import ams_fetch_pkg::*;
#(
    parameter  int unsigned QUEUE_SLOTS = FETCH_QUEUE_DEPTH_DEFAULT + 1,
    localparam int unsigned COUNT_W     = $clog2(QUEUE_SLOTS + 1),
    localparam int unsigned CREDIT_W    = $clog2(QUEUE_SLOTS + 8)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             advance_i,
    input  fetch_redirect_t                  redirect_i,
    input  logic                             redirect_vector_i,
    input  logic                             lookahead_valid_i,
    input  logic            [          31:1] lookahead_target_i,
    input  logic                             vector_go_i,
    input  logic            [          31:1] vector_target_i,
    // Occupancy for the budget
    input  logic            [   COUNT_W-1:0] queue_count_i,
    input  fetch_lane_t     [           1:0] if2_lane_i,
    input  fetch_lane_t     [           1:0] if3_lane_i,
    // BTIC lookup
    input  logic                             btic_hit_i,
    input  logic                             btic_fill_free_i,
    // The packets of a hit go straight to the queue
    /* verilator lint_off UNUSEDSIGNAL */
    input  btic_supply_t                     btic_supply_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             btic_lookup_valid_o,
    output logic            [          31:1] btic_lookup_target_o,
    output logic                             btic_hit_take_o,
    output logic                             btic_miss_take_o,
    output logic                             btic_supply_now_o,
    // ITCM request and the read for IF2
    output itcm_fetch_req_t                  itcm_req_o,
    input  logic                             itcm_gnt_i,
    output fetch_lane_t     [           1:0] lane_o,
    output logic            [           1:0] read_o,
    output logic                             done_o,
    output logic                             first_o,
    output logic            [           1:0] start_o,
    output logic                             lead_o,
    output logic            [HALFWORD_W-1:0] lead_hw_o,
    output logic                             vector_o,
    output logic                             active_o,
    output logic                             lookup_pending_o
);

  logic                          if1_active_q;
  logic                          if1_first_q;
  logic                          if1_lookup_q;  // target waits for its BTIC lookup
  logic                          if1_lead_q;  // first read goes on from a hit
  logic         [HALFWORD_W-1:0] if1_lead_hw_q;
  logic                          if1_merge_q;
  logic                          if1_collect_q;  // stream feeds the open fill
  logic                          if1_vector_q;  // vector table read still to go out
  logic                          if1_odd_q;  // stream target has bit 0 set
  logic         [           1:0] if1_start_q;
  packet_addr_t                  if1_addr_q;

  logic                          if1_valid;
  logic                          if1_first;
  logic         [           1:0] if1_start;
  packet_addr_t                  if1_addr;
  logic                          if1_lead;
  logic         [HALFWORD_W-1:0] if1_lead_hw;
  logic                          if1_merge;
  logic                          if1_collect;
  logic                          if1_vector;
  logic                          if1_odd;
  fetch_lane_t  [           1:0] if1_lane;
  logic         [           1:0] if1_outside;
  logic         [           1:0] if1_read;
  logic                          if1_room;
  logic                          if1_go;
  logic                          if1_done;
  packet_addr_t                  if1_addr_after;

  // BTIC lookup. It waits until the transfer's packet has left IF3, so the
  // transfer is the last packet in the queue while the lookup is open.
  logic                          if3_busy;
  logic                          btic_lookup_valid;
  logic         [          31:1] btic_lookup_target;
  logic                          btic_supply_room;
  logic                          btic_hit_take;
  logic                          btic_miss_take;
  logic                          btic_supply_now;

  assign if3_busy = if3_lane_i[0].live || if3_lane_i[1].live;
  assign btic_lookup_valid = if1_lookup_q && !redirect_i.valid && !if3_busy;
  assign btic_lookup_target = {if1_addr_q, if1_start_q};
  assign btic_supply_room   = CREDIT_W'(queue_count_i) + CREDIT_W'(btic_supply_i.packet_cnt)
                            <= CREDIT_W'(QUEUE_SLOTS);
  assign btic_hit_take = btic_lookup_valid && btic_hit_i && btic_supply_room;
  assign btic_miss_take = btic_lookup_valid && !btic_hit_i && btic_fill_free_i;
  assign btic_supply_now = btic_hit_take && advance_i;

  // Back end redirect first, then the stored address or the lookup's read
  always_comb begin
    if1_valid   = if1_active_q && !if1_lookup_q;
    if1_first   = if1_first_q;
    if1_start   = if1_start_q;
    if1_addr    = if1_addr_q;
    if1_lead    = if1_lead_q;
    if1_lead_hw = if1_lead_hw_q;
    if1_merge   = if1_merge_q;
    if1_collect = if1_collect_q;
    if1_vector  = if1_vector_q;
    if1_odd     = if1_odd_q;
    if (redirect_i.valid) begin
      if1_valid   = 1'b1;
      if1_first   = !redirect_vector_i;
      if1_vector  = redirect_vector_i;
      if1_start   = redirect_i.target[2:1];
      if1_addr    = redirect_i.target[31:TCM_BYTE_OFFSET_W];
      if1_odd     = redirect_i.target[0];
      if1_lead    = 1'b0;
      if1_merge   = 1'b0;
      if1_collect = 1'b0;
    end else if (btic_hit_take && !btic_supply_i.transfer) begin
      // Read on from the first halfword the hit did not supply
      if1_valid   = 1'b1;
      if1_first   = 1'b1;
      if1_start   = btic_supply_i.next[2:1];
      if1_addr    = btic_supply_i.next[31:TCM_BYTE_OFFSET_W];
      if1_lead    = btic_supply_i.lead;
      if1_lead_hw = btic_supply_i.lead_hw;
      if1_merge   = btic_supply_i.merge;
      if1_collect = 1'b0;
      if1_odd     = 1'b0;
    end else if (btic_miss_take) begin
      if1_valid   = 1'b1;
      if1_first   = 1'b1;
      if1_lead    = 1'b0;
      if1_merge   = 1'b0;
      if1_collect = 1'b1;
    end
  end

  // Only the boot address can be odd, because every other redirect source
  // clears bit 0. Such a stream faults all along like one outside ITCM, and
  // its first lane passes bit 0 on to the pc of the first instruction.
  always_comb begin
    if1_lane[0].addr = if1_addr;
    if1_lane[1].addr = if1_addr + 1'b1;
    for (int unsigned l = 0; l < 2; l++) begin
      if1_outside[l]      = if1_lane[l].addr[PACKET_AW-1:ITCM_WORD_AW] != ITCM_BASE[31:16];
      if1_lane[l].fault   = if1_outside[l] || if1_odd;
      if1_lane[l].odd     = (l == 0) && if1_first && if1_odd;
      if1_lane[l].live    = !if1_vector && ((l == 0) || if1_first);
      if1_lane[l].merge   = (l == 0) && if1_first && if1_merge;
      if1_lane[l].collect = if1_collect;
      // The vector word is read and checked but never joins the stream
      if1_read[l]         = (if1_lane[l].live || (if1_vector && (l == 0))) && !if1_lane[l].fault;
      if1_lane[l].read    = if1_read[l];
    end
  end

  // Room for what is in flight. IF3 may hold one packet beyond the queue, so
  // the budget is one more than the queue's slots. A lane that completes the
  // held packet needs no slot, and a hit's packets count from this cycle on.
  logic [CREDIT_W-1:0] if1_in_flight;

  always_comb begin
    if1_in_flight = CREDIT_W'(queue_count_i)
                  + CREDIT_W'(if2_lane_i[0].live && !if2_lane_i[0].merge)
                  + CREDIT_W'(if2_lane_i[1].live)
                  + CREDIT_W'(if3_lane_i[0].live && !if3_lane_i[0].merge)
                  + CREDIT_W'(if3_lane_i[1].live)
                  + (if1_first ? CREDIT_W'(2) : CREDIT_W'(1)) - CREDIT_W'(if1_lane[0].merge)
                  + (btic_hit_take ? CREDIT_W'(btic_supply_i.packet_cnt) : CREDIT_W'(0));
    if1_room = redirect_i.valid || if1_in_flight <= CREDIT_W'(QUEUE_SLOTS + 1);
  end

  assign if1_go         = if1_valid && if1_room && advance_i;
  assign if1_done       = if1_go && (itcm_gnt_i || !itcm_req_o.req);
  assign if1_addr_after = if1_addr + (if1_first ? PACKET_AW'(2) : PACKET_AW'(1));

  // ITCM request, banks by packet address bit 0
  always_comb begin
    itcm_req_o = '0;
    itcm_req_o.req = if1_go && |if1_read;
    itcm_req_o.even_en   = if1_go && ((if1_read[0] && !if1_lane[0].addr[0])
                                   || (if1_read[1] && !if1_lane[1].addr[0]));
    itcm_req_o.odd_en    = if1_go && ((if1_read[0] && if1_lane[0].addr[0])
                                   || (if1_read[1] && if1_lane[1].addr[0]));
    itcm_req_o.even_addr = if1_lane[0].addr[0] ? if1_lane[1].addr[ITCM_BANK_AW:1]
                                               : if1_lane[0].addr[ITCM_BANK_AW:1];
    itcm_req_o.odd_addr  = if1_lane[0].addr[0] ? if1_lane[0].addr[ITCM_BANK_AW:1]
                                               : if1_lane[1].addr[ITCM_BANK_AW:1];
  end

  // Next read. The back end wins over the lookahead redirect, which never
  // comes in a lookup cycle because IF3 is empty then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if1_active_q  <= 1'b0;
      if1_first_q   <= 1'b0;
      if1_lookup_q  <= 1'b0;
      if1_lead_q    <= 1'b0;
      if1_lead_hw_q <= '0;
      if1_merge_q   <= 1'b0;
      if1_collect_q <= 1'b0;
      if1_vector_q  <= 1'b0;
      if1_odd_q     <= 1'b0;
      if1_start_q   <= '0;
      if1_addr_q    <= '0;
    end else if (advance_i) begin
      if (redirect_i.valid || if1_valid) begin
        if1_active_q  <= !(if1_vector && if1_done);
        if1_vector_q  <= if1_vector && !if1_done;
        if1_first_q   <= if1_first && !if1_done;
        if1_lookup_q  <= 1'b0;
        if1_lead_q    <= if1_lead;
        if1_lead_hw_q <= if1_lead_hw;
        if1_merge_q   <= if1_merge;
        if1_collect_q <= if1_collect;
        if1_odd_q     <= if1_odd;
        if1_start_q   <= if1_start;
        if1_addr_q    <= if1_done ? if1_addr_after : if1_addr;
      end
      if (!redirect_i.valid && lookahead_valid_i) begin
        if1_first_q   <= 1'b1;
        if1_lookup_q  <= 1'b1;
        if1_collect_q <= 1'b0;
        if1_odd_q     <= 1'b0;
        if1_start_q   <= lookahead_target_i[2:1];
        if1_addr_q    <= lookahead_target_i[31:TCM_BYTE_OFFSET_W];
      end
      if (!redirect_i.valid && btic_hit_take && btic_supply_i.transfer) begin
        if1_first_q  <= 1'b1;
        if1_lookup_q <= 1'b1;
        if1_odd_q    <= 1'b0;
        if1_start_q  <= btic_supply_i.transfer_target[2:1];
        if1_addr_q   <= btic_supply_i.transfer_target[31:TCM_BYTE_OFFSET_W];
      end
      // Handler read after the vector word, a first read of both banks
      if (vector_go_i) begin
        if1_active_q  <= 1'b1;
        if1_first_q   <= 1'b1;
        if1_lookup_q  <= 1'b0;
        if1_lead_q    <= 1'b0;
        if1_merge_q   <= 1'b0;
        if1_collect_q <= 1'b0;
        if1_vector_q  <= 1'b0;
        if1_odd_q     <= 1'b0;
        if1_start_q   <= vector_target_i[2:1];
        if1_addr_q    <= vector_target_i[31:TCM_BYTE_OFFSET_W];
      end
    end
  end

  assign lane_o               = if1_lane;
  assign read_o               = if1_read;
  assign done_o               = if1_done;
  assign first_o              = if1_first;
  assign start_o              = if1_start;
  assign lead_o               = if1_lead;
  assign lead_hw_o            = if1_lead_hw;
  assign vector_o             = if1_vector;
  assign active_o             = if1_active_q;
  assign lookup_pending_o     = if1_lookup_q;

  assign btic_lookup_valid_o  = btic_lookup_valid;
  assign btic_lookup_target_o = btic_lookup_target;
  assign btic_hit_take_o      = btic_hit_take;
  assign btic_miss_take_o     = btic_miss_take;
  assign btic_supply_now_o    = btic_supply_now;

endmodule
