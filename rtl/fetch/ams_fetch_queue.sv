// Fetch queue. It holds DEPTH packets in flops, takes up to two packets a
// cycle at the tail and releases up to two at the head. The aligner rewrites
// the halfword masks of the two head packets as instructions leave, and a
// packet whose mask runs empty is released in the same cycle.
module ams_fetch_queue
  import ams_pkg::*;
  import ams_fetch_pkg::*;
#(
    parameter  int unsigned DEPTH   = FETCH_QUEUE_DEPTH_DEFAULT,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        en_i,
    input  logic                        flush_i,
    input  logic          [        1:0] push_cnt_i,
    input  fetch_packet_t [        1:0] push_packet_i,
    input  logic          [        1:0] pop_cnt_i,
    input  hw_mask_t      [        1:0] head_hw_valid_i,  // masks after this cycle's issue
    output fetch_packet_t [        1:0] head_o,
    output logic          [        1:0] head_valid_o,
    output logic          [COUNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  fetch_packet_t [  DEPTH-1:0] entry_q;
  logic          [  PTR_W-1:0] head_ptr_q;
  logic          [  PTR_W-1:0] tail_ptr_q;
  logic          [COUNT_W-1:0] count_q;

  function automatic logic [PTR_W-1:0] ptr_add(logic [PTR_W-1:0] ptr, logic [1:0] step);
    logic [PTR_W+1:0] sum;
    sum = {2'b00, ptr} + {{PTR_W{1'b0}}, step};
    if (sum >= (PTR_W + 2)'(DEPTH)) begin
      sum = sum - (PTR_W + 2)'(DEPTH);
    end
    return sum[PTR_W-1:0];
  endfunction

  logic [PTR_W-1:0] head_next_ptr;
  logic [PTR_W-1:0] tail_next_ptr;

  assign head_next_ptr   = ptr_add(head_ptr_q, 2'd1);
  assign tail_next_ptr   = ptr_add(tail_ptr_q, 2'd1);

  assign head_o[0]       = entry_q[head_ptr_q];
  assign head_o[1]       = entry_q[head_next_ptr];
  assign head_valid_o[0] = count_q != '0;
  assign head_valid_o[1] = count_q > COUNT_W'(1);
  assign count_o         = count_q;

  // Pointers and count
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
        head_ptr_q <= ptr_add(head_ptr_q, pop_cnt_i);
        tail_ptr_q <= ptr_add(tail_ptr_q, push_cnt_i);
        count_q    <= count_q - COUNT_W'(pop_cnt_i) + COUNT_W'(push_cnt_i);
      end
    end
  end

  // Entries. A push may land in a slot released in the same cycle, so it
  // comes after the mask updates.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else if (en_i && !flush_i) begin
      if (pop_cnt_i == 2'd0 && head_valid_o[0]) begin
        entry_q[head_ptr_q].hw_valid <= head_hw_valid_i[0];
      end
      if (pop_cnt_i == 2'd0 && head_valid_o[1]) begin
        entry_q[head_next_ptr].hw_valid <= head_hw_valid_i[1];
      end
      if (pop_cnt_i == 2'd1 && head_valid_o[1]) begin
        entry_q[head_next_ptr].hw_valid <= head_hw_valid_i[1];
      end
      if (push_cnt_i != 2'd0) begin
        entry_q[tail_ptr_q] <= push_packet_i[0];
      end
      if (push_cnt_i == 2'd2) begin
        entry_q[tail_next_ptr] <= push_packet_i[1];
      end
    end
  end

endmodule
