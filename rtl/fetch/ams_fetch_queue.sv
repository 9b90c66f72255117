// Fetch queue. It holds DEPTH packets in flops, takes up to three packets a
// cycle at the tail and releases up to two at the head. The aligner rewrites
// the halfword masks of the two head packets as instructions leave, and a
// packet whose mask runs empty is released in the same cycle unless it is a
// BTIC packet held for the rest of its halfwords, which a later push merges in.
// We build the next state once for each issue count, so the issue count,
// which comes late in the cycle, only picks one of three in front of the flops.
module ams_fetch_queue
  import ams_pkg::*;
  import ams_fetch_pkg::*;
#(
    parameter  int unsigned DEPTH   = FETCH_QUEUE_DEPTH_DEFAULT,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  en_i,
    input  logic                                  flush_i,
    input  logic          [             1:0]      issue_cnt_i,
    // Indexed by the issue count, the masks after this cycle's issue
    input  logic          [             2:0][1:0] push_cnt_i,
    input  logic          [             2:0][1:0] pop_cnt_i,
    input  hw_mask_t      [             2:0][1:0] head_hw_valid_i,
    input  fetch_packet_t [BTIC_PACKETS-1:0]      push_packet_i,
    input  logic                                  push_merge_i,     // packet 0 completes the tail
    input  logic                                  push_supply_i,    // the push is a BTIC hit
    input  logic                                  tail_hit_i,       // the tail's transfer hits now
    input  logic                                  tail_hit_we_i,
    // Last hit's halfwords, a cycle late
    input  hw_mask_t      [BTIC_PACKETS-1:0]      supply_fault_i,
    output fetch_packet_t [             1:0]      head_o,
    output logic          [             1:0]      head_valid_o,
    output logic          [     COUNT_W-1:0]      count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  fetch_packet_t [DEPTH-1:0] entry_q;
  logic [PTR_W-1:0] head_ptr_q;
  logic [PTR_W-1:0] tail_ptr_q;
  logic [COUNT_W-1:0] count_q;

  // Packets of the last hit, for the late fault
  logic [BTIC_PACKETS-1:0] supply_live_q;
  logic [BTIC_PACKETS-1:0][PTR_W-1:0] supply_ptr_q;

  function automatic logic [PTR_W-1:0] ptr_add(logic [PTR_W-1:0] ptr, logic [1:0] step);
    logic [PTR_W+1:0] sum;
    sum = {2'b00, ptr} + {{PTR_W{1'b0}}, step};
    if (sum >= (PTR_W + 2)'(DEPTH)) begin
      sum = sum - (PTR_W + 2)'(DEPTH);
    end
    return sum[PTR_W-1:0];
  endfunction

  logic [PTR_W-1:0] head_next_ptr;
  logic [PTR_W-1:0] last_ptr;

  assign head_next_ptr = ptr_add(head_ptr_q, 2'd1);
  assign last_ptr      = (tail_ptr_q == '0) ? PTR_W'(DEPTH - 1) : tail_ptr_q - 1'b1;

  // Merge and new slots for each issue count
  logic [2:0]      merge;
  logic [2:0][1:0] alloc_cnt;

  always_comb begin
    for (int unsigned c = 0; c < 3; c++) begin
      merge[c]     = push_merge_i && push_cnt_i[c] != 2'd0;
      alloc_cnt[c] = push_cnt_i[c] - 2'(merge[c]);
    end
  end

  // Packets that take a new slot
  fetch_packet_t [BTIC_PACKETS-1:0] alloc_packet;

  always_comb begin
    for (int unsigned a = 0; a < BTIC_PACKETS; a++) begin
      alloc_packet[a] = push_packet_i[a];
      if (push_merge_i) begin
        alloc_packet[a] = (a + 1 < BTIC_PACKETS) ? push_packet_i[(a+1)%BTIC_PACKETS] : '0;
      end
    end
  end

  // Head view with the late fault and the live hit applied
  always_comb begin
    logic [1:0][PTR_W-1:0] head_ptr;
    head_ptr[0] = head_ptr_q;
    head_ptr[1] = head_next_ptr;
    for (int unsigned h = 0; h < 2; h++) begin
      head_o[h] = '0;
      for (int unsigned e = 0; e < DEPTH; e++) begin
        if (head_ptr[h] == PTR_W'(e)) head_o[h] = entry_q[e];
      end
      for (int unsigned p = 0; p < BTIC_PACKETS; p++) begin
        if (supply_live_q[p] && supply_ptr_q[p] == head_ptr[h]) begin
          head_o[h].hw_fault = head_o[h].hw_fault | supply_fault_i[p];
        end
      end
      if (tail_hit_i && head_ptr[h] == last_ptr && 32'(count_q) > h) begin
        head_o[h].btic_hit = 1'b1;
      end
    end
  end

  assign head_valid_o[0] = count_q != '0;
  assign head_valid_o[1] = count_q > COUNT_W'(1);
  assign count_o         = count_q;

  // Pointers and count
  logic [2:0][  PTR_W-1:0] head_ptr_next;
  logic [2:0][  PTR_W-1:0] tail_ptr_next;
  logic [2:0][COUNT_W-1:0] count_next;

  always_comb begin
    for (int unsigned c = 0; c < 3; c++) begin
      head_ptr_next[c] = ptr_add(head_ptr_q, pop_cnt_i[c]);
      tail_ptr_next[c] = ptr_add(tail_ptr_q, alloc_cnt[c]);
      count_next[c]    = count_q - COUNT_W'(pop_cnt_i[c]) + COUNT_W'(alloc_cnt[c]);
    end
  end

  // A count of three never comes, and it picks the same as one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_ptr_q <= '0;
      tail_ptr_q <= '0;
      count_q    <= '0;
    end else if (en_i) begin
      if (flush_i) begin
        head_ptr_q <= '0;
        tail_ptr_q <= '0;
        count_q    <= '0;
      end else begin
        unique case (issue_cnt_i)
          2'd0: begin
            head_ptr_q <= head_ptr_next[0];
            tail_ptr_q <= tail_ptr_next[0];
            count_q    <= count_next[0];
          end
          2'd2: begin
            head_ptr_q <= head_ptr_next[2];
            tail_ptr_q <= tail_ptr_next[2];
            count_q    <= count_next[2];
          end
          default: begin
            head_ptr_q <= head_ptr_next[1];
            tail_ptr_q <= tail_ptr_next[1];
            count_q    <= count_next[1];
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      supply_live_q <= '0;
      supply_ptr_q  <= '0;
    end else if (en_i) begin
      supply_live_q <= '0;
      // A hit's push count is the same for every issue count
      if (!flush_i && push_supply_i) begin
        for (int unsigned p = 0; p < BTIC_PACKETS; p++) begin
          supply_live_q[p] <= 32'(p) < 32'(push_cnt_i[0]);
          supply_ptr_q[p]  <= ptr_add(tail_ptr_q, 2'(p));
        end
      end
    end
  end

  // Tail packet, and its mask after this cycle's issue. Only its masks are read.
  /* verilator lint_off UNUSEDSIGNAL */
  fetch_packet_t       last_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  hw_mask_t      [2:0] last_hw_valid;

  always_comb begin
    last_entry = '0;
    for (int unsigned e = 0; e < DEPTH; e++) begin
      if (last_ptr == PTR_W'(e)) last_entry = entry_q[e];
    end
    for (int unsigned c = 0; c < 3; c++) begin
      last_hw_valid[c] = last_entry.hw_valid;
      if (count_q == COUNT_W'(1)) last_hw_valid[c] = head_hw_valid_i[c][0];
      if (count_q == COUNT_W'(2)) last_hw_valid[c] = head_hw_valid_i[c][1];
    end
  end

  // Entries with the late faults and the hit bit, which do not wait on the
  // issue count
  fetch_packet_t [DEPTH-1:0] entry_marked;

  always_comb begin
    entry_marked = entry_q;
    // Late faults, selected per entry so that no index passes the last entry
    for (int unsigned p = 0; p < BTIC_PACKETS; p++) begin
      for (int unsigned e = 0; e < DEPTH; e++) begin
        if (supply_live_q[p] && supply_ptr_q[p] == PTR_W'(e) && supply_fault_i[p] != '0) begin
          entry_marked[e].hw_fault = entry_q[e].hw_fault | supply_fault_i[p];
        end
      end
    end
    if (tail_hit_we_i && count_q != '0) begin
      entry_marked[last_ptr].btic_hit = 1'b1;
    end
  end

  // Entries for each issue count. Later writes win: mask updates, the merge,
  // then new packets, which may land in a slot released this cycle.
  fetch_packet_t [2:0][DEPTH-1:0] entry_next;

  always_comb begin
    for (int unsigned c = 0; c < 3; c++) begin
      entry_next[c] = entry_marked;
      // Bit 0 of an odd target goes with slot 0 only, which any issue takes
      if (pop_cnt_i[c] == 2'd0 && head_valid_o[0]) begin
        entry_next[c][head_ptr_q].hw_valid = head_hw_valid_i[c][0];
        if (c != 0) entry_next[c][head_ptr_q].odd = 1'b0;
      end
      if (pop_cnt_i[c] != 2'd2 && head_valid_o[1]) begin
        entry_next[c][head_next_ptr].hw_valid = head_hw_valid_i[c][1];
      end
      if (merge[c]) begin
        for (int unsigned k = 0; k < PACKET_SLOTS; k++) begin
          if (push_packet_i[0].hw_valid[k]) begin
            entry_next[c][last_ptr].data[HALFWORD_W*k+:HALFWORD_W] =
                push_packet_i[0].data[HALFWORD_W*k+:HALFWORD_W];
          end
        end
        entry_next[c][last_ptr].hw_valid = last_hw_valid[c] | push_packet_i[0].hw_valid;
        entry_next[c][last_ptr].hw_is32 = last_entry.hw_is32 | push_packet_i[0].hw_is32;
        entry_next[c][last_ptr].hw_taken = last_entry.hw_taken | push_packet_i[0].hw_taken;
        entry_next[c][last_ptr].hw_fault = last_entry.hw_fault | push_packet_i[0].hw_fault;
        entry_next[c][last_ptr].hw_fault_ecc =
            last_entry.hw_fault_ecc | push_packet_i[0].hw_fault_ecc;
        entry_next[c][last_ptr].hold = 1'b0;
      end
      for (int unsigned a = 0; a < BTIC_PACKETS; a++) begin
        if (32'(a) < 32'(alloc_cnt[c])) begin
          entry_next[c][ptr_add(tail_ptr_q, 2'(a))] = alloc_packet[a];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else if (en_i && !flush_i) begin
      unique case (issue_cnt_i)
        2'd0:    entry_q <= entry_next[0];
        2'd2:    entry_q <= entry_next[2];
        default: entry_q <= entry_next[1];
      endcase
    end
  end

endmodule
