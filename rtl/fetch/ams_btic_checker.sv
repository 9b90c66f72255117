// BTIC assertions

// The checker looks at a few fields of wide signals
/* verilator lint_off UNUSEDSIGNAL */
module ams_btic_checker
  import ams_pkg::*;
  import ams_fetch_pkg::*;
#(
    parameter  int unsigned ENTRIES      = BTIC_ENTRIES_DEFAULT,
    localparam int unsigned INDEX_W      = $clog2(ENTRIES),
    localparam int unsigned FILL_W       = $clog2(BTIC_FILLS),
    localparam int unsigned FILL_COUNT_W = $clog2(BTIC_FILLS + 1)
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            en_i,
    input logic                            lookup_valid_i,
    input logic                            lookup_take_i,
    input logic                            lookup_hit_o,
    input logic                            fill_free_o,
    input btic_notice_t                    notice_i,
    input logic                            slave_flush_i,
    input logic                            flush_any,
    input logic                            open_now,
    input logic                            retire_write,
    input logic         [     INDEX_W-1:0] retire_victim,
    input logic         [      FILL_W-1:0] fill_head_q,
    input logic         [      FILL_W-1:0] fill_youngest,
    input logic         [FILL_COUNT_W-1:0] fill_count_q,
    input logic         [FILL_COUNT_W-1:0] committed_count,
    input logic         [FILL_COUNT_W-1:0] released_count,
    input logic         [  BTIC_FILLS-1:0] fill_live_q,
    input logic         [  BTIC_FILLS-1:0] fill_committed_q,
    input logic         [  BTIC_FILLS-1:0] fill_released_q,
    input btic_line_t                      hit_line,
    input btic_line_t                      retire_line,
    input logic         [     ENTRIES-1:0] entry_hit,
    input logic         [  BTIC_FILLS-1:0] fill_hit,
    input logic         [     ENTRIES-1:0] entry_valid_q
);

  // Every flush starts a new epoch. Each fill and each entry remembers the
  // epoch its bytes were collected in, and a hit must come from this one.
  logic [7:0] epoch_q;
  logic [BTIC_FILLS-1:0][7:0] fill_epoch_q;
  logic [ENTRIES-1:0][7:0] entry_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q       <= '0;
      fill_epoch_q  <= '0;
      entry_epoch_q <= '0;
    end else begin
      if (retire_write && !flush_any) begin
        entry_epoch_q[retire_victim] <= fill_epoch_q[fill_head_q];
      end
      if (open_now) begin
        fill_epoch_q[FILL_W'(32'(fill_head_q)+32'(fill_count_q))] <= epoch_q;
      end
      if (flush_any) begin
        epoch_q <= epoch_q + 1'b1;
      end
    end
  end

  logic fresh;

  always_comb begin
    fresh = 1'b1;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (entry_hit[e] && entry_epoch_q[e] != epoch_q) fresh = 1'b0;
    end
    for (int unsigned f = 0; f < BTIC_FILLS; f++) begin
      if (fill_hit[f] && fill_epoch_q[f] != epoch_q) fresh = 1'b0;
    end
  end

  hit_is_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i && lookup_hit_o |-> fresh);

  one_source_per_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones({entry_hit, fill_hit}) <= 1);

  // Fills commit in program order. The check skips the first unfrozen cycle
  // after a slave write into ITCM, because a transfer that waited in WB across
  // the write (behind a peripheral access, or ahead of an interrupt take)
  // commits there after the write's flush has dropped its fill.
  logic slave_flushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slave_flushed_q <= 1'b0;
    end else if (slave_flush_i) begin
      slave_flushed_q <= 1'b1;
    end else if (en_i) begin
      slave_flushed_q <= 1'b0;
    end
  end

  commit_finds_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    en_i && notice_i.commit && !slave_flushed_q |-> committed_count < fill_count_q);

  logic committed_prefix;

  always_comb begin
    committed_prefix = 1'b1;
    for (int unsigned age = 0; age < BTIC_FILLS; age++) begin
      if (32'(age) >= 32'(committed_count) && 32'(age) < 32'(fill_count_q)
          && fill_committed_q[FILL_W'(32'(fill_head_q) + age)]) begin
        committed_prefix = 1'b0;
      end
    end
  end

  committed_fills_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) committed_prefix);

  // Release in program order
  logic released_prefix;

  always_comb begin
    released_prefix = released_count <= committed_count;
    for (int unsigned age = 0; age < BTIC_FILLS; age++) begin
      if (32'(age) >= 32'(released_count) && 32'(age) < 32'(fill_count_q)
          && fill_released_q[FILL_W'(32'(fill_head_q) + age)]) begin
        released_prefix = 1'b0;
      end
    end
  end

  released_fills_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) released_prefix);

  // A hit costs K = 0 only when it supplies 16 bytes or the stream's next
  // transfer, so no entry or fill that a hit can reach may hold less.
  hit_is_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_valid_i && lookup_hit_o |-> hit_line.count == BTIC_COUNT_W'(BTIC_HW)
                                       || hit_line.transfer);

  entry_written_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire_write && !flush_any |-> retire_line.count == BTIC_COUNT_W'(BTIC_HW)
                                   || retire_line.transfer);

  // Only released fills survive a redirect
  discard_keeps_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    en_i && notice_i.discard |=> (fill_live_q & ~fill_released_q) == '0);

  fill_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(fill_count_q) <= BTIC_FILLS && $countones(
      fill_live_q
  ) == 32'(fill_count_q));

  // A miss opens a fill only when one is free, and never beside a flush
  open_needs_free_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_now |-> fill_free_o && !lookup_hit_o && !flush_any);

  flush_clears_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_any |=> entry_valid_q == '0 && fill_count_q == '0);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
