// Branch target instruction cache. Each entry holds the stream halfwords at
// one target and is looked up in IF1 by halfword address. A miss opens a
// pending fill that picks its victim at once and collects the halfwords as
// they leave IF3. The fill writes its entry once its transfer has committed
// and its target has issued, and a redirect or flush before that drops it.
module ams_btic
  import ams_pkg::*;
  import ams_fetch_pkg::*;
#(
    parameter  int unsigned ENTRIES = BTIC_ENTRIES_DEFAULT,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,
    // Lookup in IF1
    input logic lookup_valid_i,
    input logic [31:1] lookup_target_i,
    input logic lookup_take_i,  // the hit is supplied or the miss opens its fill
    output logic lookup_hit_o,
    output logic fill_free_o,
    output btic_supply_t supply_o,
    // Halfwords leaving IF3 for the queue
    input logic [1:0] collect_valid_i,
    input fetch_packet_t [1:0] collect_packet_i,
    input logic [31:1] collect_target_i,
    // Back end and slave port
    input logic stream_end_i,  // back end redirect
    input btic_notice_t notice_i,
    input logic target_issued_i,  // a missed transfer's target issued, a cycle late
    input logic slave_flush_i,  // acts in frozen cycles too
    // mbticsel and mbtictag
    input logic [INDEX_W-1:0] csr_index_i,
    input logic csr_we_i,
    input logic [31:0] csr_wdata_i,
    output logic [31:0] csr_rdata_o
);

  localparam int unsigned FILL_W = $clog2(BTIC_FILLS);
  localparam int unsigned FILL_COUNT_W = $clog2(BTIC_FILLS + 1);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic       [     ENTRIES-1:0]              entry_valid_q;
  logic       [     ENTRIES-1:0]              entry_lock_q;
  logic       [     ENTRIES-1:0][       31:1] entry_tag_q;
  btic_line_t [     ENTRIES-1:0]              entry_line_q;
  logic       [     INDEX_W-1:0]              pointer_q;

  // Fills sit in a ring in program order, oldest at fill_head_q
  logic       [  BTIC_FILLS-1:0]              fill_live_q;
  logic       [  BTIC_FILLS-1:0]              fill_committed_q;
  logic       [  BTIC_FILLS-1:0]              fill_released_q;  // its target has issued
  logic       [  BTIC_FILLS-1:0]              fill_open_q;
  logic       [  BTIC_FILLS-1:0]              fill_has_victim_q;
  logic       [  BTIC_FILLS-1:0][INDEX_W-1:0] fill_victim_q;
  logic       [  BTIC_FILLS-1:0][INDEX_W-1:0] fill_pointer_q;  // pointer before its choice
  logic       [  BTIC_FILLS-1:0][       31:1] fill_target_q;
  btic_line_t [  BTIC_FILLS-1:0]              fill_line_q;
  logic       [      FILL_W-1:0]              fill_head_q;
  logic       [FILL_COUNT_W-1:0]              fill_count_q;

  logic                                       flush;
  logic                                       flush_any;

  assign flush     = en_i && notice_i.flush;
  assign flush_any = flush || slave_flush_i;

  function automatic logic [FILL_W-1:0] fill_slot(logic [FILL_W-1:0] base, int unsigned step);
    return FILL_W'(32'(base) + step);
  endfunction

  // Fill ages and the youngest fill
  logic [BTIC_FILLS-1:0][FILL_W-1:0] fill_age;
  logic [    FILL_W-1:0]             fill_youngest;

  always_comb begin
    for (int unsigned f = 0; f < BTIC_FILLS; f++) begin
      fill_age[f] = FILL_W'(f) - fill_head_q;
    end
    fill_youngest = fill_slot(fill_head_q, 32'(fill_count_q) + BTIC_FILLS - 1);
  end

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------

  // An entry chosen as victim by a live fill no longer hits. A fill hits
  // unless a younger fill took the same victim.
  logic [ENTRIES-1:0]    entry_masked;
  logic [ENTRIES-1:0]    entry_hit;
  logic [BTIC_FILLS-1:0] fill_hit;
  logic [BTIC_FILLS-1:0] fill_superseded_q;  // a younger fill took the same victim
  logic [BTIC_FILLS-1:0] fill_overwritten_q;  // an mbtictag write to the victim came after it

  always_comb begin
    entry_masked = '0;
    for (int unsigned f = 0; f < BTIC_FILLS; f++) begin
      if (fill_live_q[f] && fill_has_victim_q[f]) begin
        entry_masked[fill_victim_q[f]] = 1'b1;
      end
    end
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      entry_hit[e] = entry_valid_q[e] && !entry_masked[e] && entry_tag_q[e] == lookup_target_i;
    end
    for (int unsigned f = 0; f < BTIC_FILLS; f++) begin
      fill_hit[f] = fill_live_q[f] && fill_has_victim_q[f] && !fill_superseded_q[f]
                  && fill_target_q[f] == lookup_target_i;
    end
  end

  assign lookup_hit_o = |entry_hit || |fill_hit;
  assign fill_free_o  = 32'(fill_count_q) < BTIC_FILLS;

  btic_line_t hit_line;
  btic_line_t collect_line;
  logic       collect_close;
  logic       collect_pending;

  always_comb begin
    hit_line = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (entry_hit[e]) hit_line = hit_line | entry_line_q[e];
    end
    // The youngest fill may still take its last halfwords in this cycle
    for (int unsigned f = 0; f < BTIC_FILLS; f++) begin
      if (fill_hit[f]) begin
        hit_line = hit_line | ((collect_pending && FILL_W'(f) == fill_youngest) ? collect_line
                                                                                 : fill_line_q[f]);
      end
    end
  end

  // Victim of a miss
  logic [ENTRIES-1:0] locked_match;
  logic               victim_locked;
  logic [INDEX_W-1:0] victim_locked_index;
  logic               victim_round;
  logic [INDEX_W-1:0] victim_round_index;
  logic               miss_has_victim;
  logic [INDEX_W-1:0] miss_victim;
  logic [INDEX_W-1:0] miss_pointer;

  always_comb begin
    victim_locked       = 1'b0;
    victim_locked_index = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      locked_match[e] = entry_lock_q[e] && entry_tag_q[e] == lookup_target_i;
      if (locked_match[e]) begin
        victim_locked       = 1'b1;
        victim_locked_index = INDEX_W'(e);
      end
    end
  end

  // Rotated priority pick over the unlocked entries
  always_comb begin
    logic [2*ENTRIES-1:0] unlocked_twice;
    unlocked_twice     = {~entry_lock_q, ~entry_lock_q};
    victim_round       = 1'b0;
    victim_round_index = '0;
    for (int k = 2 * ENTRIES - 1; k >= 0; k--) begin
      if (unlocked_twice[k] && k >= int'(pointer_q) && k < int'(pointer_q) + int'(ENTRIES)) begin
        victim_round       = 1'b1;
        victim_round_index = INDEX_W'(k);
      end
    end
  end

  always_comb begin
    miss_has_victim = victim_locked || victim_round;
    miss_victim     = victim_locked ? victim_locked_index : victim_round_index;
    miss_pointer    = pointer_q;
    if (!victim_locked && victim_round) begin
      miss_pointer = victim_round_index + 1'b1;
      if (32'(victim_round_index) == ENTRIES - 1) miss_pointer = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Hit halfwords as packets
  // ---------------------------------------------------------------------------

  always_comb begin
    logic [1:0] offset;
    logic [4:0] span;
    offset   = lookup_target_i[2:1];
    span     = 5'(offset) + 5'(hit_line.count);
    supply_o = '0;
    for (int unsigned p = 0; p < BTIC_PACKETS; p++) begin
      supply_o.packet[p].addr = lookup_target_i[31:TCM_BYTE_OFFSET_W] + PACKET_AW'(p);
      for (int unsigned k = 0; k < PACKET_SLOTS; k++) begin
        int         index;
        logic [2:0] slot;
        index = int'(PACKET_SLOTS * p + k) - int'(offset);
        slot  = 3'(index);
        if (index >= 0 && index < int'(BTIC_HW)) begin
          if (index < int'(hit_line.count)) begin
            supply_o.packet[p].hw_valid[k]     = 1'b1;
            supply_o.packet[p].hw_is32[k]      = hit_line.is32[slot];
            supply_o.packet[p].hw_taken[k]     = hit_line.taken[slot];
            supply_o.packet[p].hw_fault[k]     = hit_line.fault[slot];
            supply_o.packet[p].hw_fault_ecc[k] = hit_line.fault_ecc[slot];
          end
          supply_o.packet[p].data[HALFWORD_W*k+:HALFWORD_W] = hit_line.hw[slot];
        end
      end
    end
    supply_o.packet_cnt = 2'((span + 5'd3) >> 2);
    if (hit_line.count == '0) supply_o.packet_cnt = 2'd0;
    supply_o.transfer        = hit_line.transfer;
    supply_o.transfer_target = hit_line.transfer_target;
    supply_o.next            = lookup_target_i + 31'(hit_line.count);
    supply_o.merge           = !hit_line.transfer && hit_line.count != '0 && span[1:0] != 2'd0;
    supply_o.lead            = 1'b0;
    supply_o.lead_hw         = '0;
    if (hit_line.count != '0) begin
      supply_o.lead    = hit_line.is32[3'(hit_line.count-1'b1)];
      supply_o.lead_hw = hit_line.hw[3'(hit_line.count-1'b1)];
    end
    for (int unsigned p = 0; p < BTIC_PACKETS; p++) begin
      supply_o.packet[p].hold = supply_o.merge && 2'(p + 1) == supply_o.packet_cnt;
    end
  end

  // ---------------------------------------------------------------------------
  // Collection into the youngest fill
  // ---------------------------------------------------------------------------


  always_comb begin
    int unsigned position;
    collect_line  = fill_line_q[fill_youngest];
    collect_close = 1'b0;
    position      = 32'(collect_line.count);
    for (int unsigned l = 0; l < 2; l++) begin
      if (collect_valid_i[l]) begin
        for (int unsigned k = 0; k < PACKET_SLOTS; k++) begin
          if (collect_packet_i[l].hw_valid[k] && position < BTIC_HW && !collect_line.transfer) begin
            collect_line.hw[position] = collect_packet_i[l].data[HALFWORD_W*k+:HALFWORD_W];
            collect_line.is32[position] = collect_packet_i[l].hw_is32[k];
            collect_line.taken[position] = collect_packet_i[l].hw_taken[k];
            collect_line.fault[position] = collect_packet_i[l].hw_fault[k];
            collect_line.fault_ecc[position] = collect_packet_i[l].hw_fault_ecc[k];
            if (collect_packet_i[l].hw_taken[k]) begin
              collect_line.transfer        = 1'b1;
              collect_line.transfer_target = collect_target_i;
            end
            position++;
          end
        end
      end
    end
    collect_line.count = BTIC_COUNT_W'(position);
    collect_close = position >= BTIC_HW || collect_line.transfer;
  end

  // ---------------------------------------------------------------------------
  // Fill bookkeeping
  // ---------------------------------------------------------------------------

  logic                    collect_now;
  logic                    commit_now;
  logic [      FILL_W-1:0] commit_slot;
  logic                    discard_now;
  logic [FILL_COUNT_W-1:0] kept;  // fills left after a discard
  logic                    open_now;
  logic                    retire_now;
  logic [  BTIC_FILLS-1:0] open_after;
  logic [  BTIC_FILLS-1:0] committed_after;
  logic [FILL_COUNT_W-1:0] committed_count;
  logic                    release_now;
  logic [      FILL_W-1:0] release_slot;
  logic [  BTIC_FILLS-1:0] released_after;
  logic [FILL_COUNT_W-1:0] released_count;

  always_comb begin
    committed_count = '0;
    released_count  = '0;
    for (int unsigned f = 0; f < BTIC_FILLS; f++) begin
      committed_count += FILL_COUNT_W'(fill_live_q[f] && fill_committed_q[f]);
      released_count += FILL_COUNT_W'(fill_live_q[f] && fill_released_q[f]);
    end
  end

  assign collect_pending = (|collect_valid_i) && fill_count_q != '0 && fill_open_q[fill_youngest];
  assign collect_now = en_i && collect_pending;
  assign commit_now = en_i && notice_i.commit && committed_count < fill_count_q;
  assign commit_slot = fill_slot(fill_head_q, 32'(committed_count));
  assign discard_now = en_i && notice_i.discard;

  // Release in program order
  assign release_now = (en_i || slave_flush_i) && target_issued_i && released_count < committed_count;
  assign release_slot = fill_slot(fill_head_q, 32'(released_count));

  // A redirect drops every fill that is not released, even one whose bytes
  // are all in, so that the model can tell which fills survive from the
  // program alone. A released fill is always complete.
  always_comb begin
    kept = fill_count_q;
    if (discard_now) begin
      kept = released_count + FILL_COUNT_W'(release_now);
    end
  end

  always_comb begin
    open_after      = fill_open_q;
    committed_after = fill_committed_q;
    released_after  = fill_released_q;
    if (collect_now && collect_close) open_after[fill_youngest] = 1'b0;
    // The fill closes when the redirect reaches fetch, a cycle after the
    // discard, so that the packet IF3 held in the discard cycle still gets in.
    if (en_i && stream_end_i) open_after = '0;
    if (commit_now) committed_after[commit_slot] = 1'b1;
    if (release_now) released_after[release_slot] = 1'b1;
  end

  // Oldest fill retires
  assign retire_now = fill_count_q != '0 && released_after[fill_head_q]
                    && (!open_after[fill_head_q] || flush_any) && (en_i || slave_flush_i);

  assign open_now = en_i && lookup_valid_i && lookup_take_i && !lookup_hit_o && fill_free_o
                  && !discard_now && !flush_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_live_q      <= '0;
      fill_committed_q <= '0;
      fill_released_q  <= '0;
      fill_open_q      <= '0;
      fill_head_q      <= '0;
      fill_count_q     <= '0;
    end else if (en_i || slave_flush_i) begin
      logic [      FILL_W-1:0] head;
      logic [FILL_COUNT_W-1:0] count;
      logic [  BTIC_FILLS-1:0] live;
      head  = fill_head_q;
      count = kept;
      live  = fill_live_q;
      for (int unsigned f = 0; f < BTIC_FILLS; f++) begin
        if (32'(fill_age[f]) >= 32'(kept)) live[f] = 1'b0;
      end
      if (retire_now) begin
        live[head] = 1'b0;
        head       = head + 1'b1;
        count      = count - 1'b1;
      end
      if (flush_any) begin
        live  = '0;
        count = '0;
      end
      if (open_now) begin
        live[fill_slot(head, 32'(count))] = 1'b1;
      end
      fill_live_q      <= live;
      fill_head_q      <= head;
      fill_count_q     <= count + FILL_COUNT_W'(open_now);
      fill_committed_q <= committed_after & live;
      fill_released_q  <= released_after & live;
      fill_open_q      <= open_after & live;
      if (open_now) begin
        fill_committed_q[fill_slot(head, 32'(count))] <= 1'b0;
        fill_released_q[fill_slot(head, 32'(count))]  <= 1'b0;
        fill_open_q[fill_slot(head, 32'(count))]      <= 1'b1;
      end
    end
  end

  // Fill contents
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_superseded_q  <= '0;
      fill_overwritten_q <= '0;
      fill_has_victim_q  <= '0;
      fill_victim_q      <= '0;
      fill_pointer_q     <= '0;
      fill_target_q      <= '0;
      fill_line_q        <= '0;
    end else if (en_i) begin
      if (collect_now) begin
        fill_line_q[fill_youngest] <= collect_line;
      end
      // Fills that survive a discard have no younger fill left
      if (discard_now) begin
        fill_superseded_q <= '0;
      end
      // A committed fill that still collects when mbtictag writes its victim
      // must not write the entry later, because the CSR write is younger
      if (csr_we_i) begin
        for (int unsigned f = 0; f < BTIC_FILLS; f++) begin
          if (fill_live_q[f] && fill_has_victim_q[f] && fill_victim_q[f] == csr_index_i) begin
            fill_overwritten_q[f] <= 1'b1;
          end
        end
      end
      if (open_now) begin
        logic [FILL_W-1:0] slot;
        slot = fill_slot(fill_head_q, 32'(fill_count_q));
        for (int unsigned f = 0; f < BTIC_FILLS; f++) begin
          if (fill_live_q[f] && fill_has_victim_q[f] && miss_has_victim
              && fill_victim_q[f] == miss_victim) begin
            fill_superseded_q[f] <= 1'b1;
          end
        end
        fill_superseded_q[slot]  <= 1'b0;
        fill_overwritten_q[slot] <= 1'b0;
        fill_has_victim_q[slot]  <= miss_has_victim;
        fill_victim_q[slot]      <= miss_victim;
        fill_pointer_q[slot]     <= pointer_q;
        fill_target_q[slot]      <= lookup_target_i;
        fill_line_q[slot]        <= '0;
      end
    end
  end

  // Round-robin pointer
  logic              pointer_restore;
  logic [FILL_W-1:0] pointer_restore_slot;

  always_comb begin
    pointer_restore      = 1'b0;
    pointer_restore_slot = fill_slot(fill_head_q, 32'(kept));
    if ((discard_now || flush_any) && fill_count_q != '0) begin
      // Released fills have moved the pointer for good
      if (flush_any) begin
        pointer_restore_slot = fill_slot(fill_head_q, 32'(released_count) + 32'(release_now));
        pointer_restore = 32'(released_count) + 32'(release_now) < 32'(fill_count_q);
      end else begin
        pointer_restore = kept < fill_count_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (en_i || slave_flush_i) begin
      if (pointer_restore) begin
        pointer_q <= fill_pointer_q[pointer_restore_slot];
      end else if (open_now) begin
        pointer_q <= miss_pointer;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  logic [INDEX_W-1:0] retire_victim;
  logic               retire_write;
  logic               csr_write;

  assign retire_victim = fill_victim_q[fill_head_q];
  assign retire_write  = retire_now && fill_has_victim_q[fill_head_q] && !fill_overwritten_q[fill_head_q];
  assign csr_write = en_i && csr_we_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      entry_lock_q  <= '0;
      entry_tag_q   <= '0;
    end else if (en_i || slave_flush_i) begin
      if (retire_write) begin
        entry_valid_q[retire_victim] <= 1'b1;
        entry_tag_q[retire_victim]   <= fill_target_q[fill_head_q];
      end
      // A flush keeps tags and locks
      if (flush_any) begin
        entry_valid_q <= '0;
      end
      // The CSR write is younger than any fill that retires with it
      if (csr_write) begin
        entry_valid_q[csr_index_i] <= 1'b0;
        entry_lock_q[csr_index_i]  <= csr_wdata_i[0];
        entry_tag_q[csr_index_i]   <= csr_wdata_i[31:1];
      end
    end
  end

  // A fill that closes in the cycle it retires writes what it collects then
  btic_line_t retire_line;

  assign retire_line = (collect_now && fill_youngest == fill_head_q) ? collect_line
                                                                     : fill_line_q[fill_head_q];

  always_ff @(posedge clk_i) begin
    if (retire_write && !flush_any) begin
      entry_line_q[retire_victim] <= retire_line;
    end
  end

  // mbtictag read value
  assign csr_rdata_o = {
    entry_tag_q[csr_index_i][31:2], entry_valid_q[csr_index_i], entry_lock_q[csr_index_i]
  };

endmodule
