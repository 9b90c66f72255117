// BTIC freshness in the form the prover reads. A shadow bit per entry and per
// fill says that all it holds was collected after the last flush, and a hit
// may only come from such an entry or fill. A redirect leaves released fills
// only.
module ams_btic_props
  import ams_pkg::*;
  import ams_fetch_pkg::*;
#(
    parameter int unsigned ENTRIES = BTIC_ENTRIES_DEFAULT,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned FILL_W = $clog2(BTIC_FILLS),
    localparam int unsigned FILL_COUNT_W = $clog2(BTIC_FILLS + 1)
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    en_i,
    input logic                    lookup_valid_i,
    input logic                    lookup_hit_o,
    input logic                    flush_any,
    input logic                    open_now,
    input logic                    retire_write,
    input logic [     INDEX_W-1:0] retire_victim,
    input logic [      FILL_W-1:0] fill_head_q,
    input logic [FILL_COUNT_W-1:0] fill_count_q,
    input logic [  BTIC_FILLS-1:0] fill_live_q,
    input logic [  BTIC_FILLS-1:0] fill_committed_q,
    input logic [  BTIC_FILLS-1:0] fill_released_q,
    input logic [FILL_COUNT_W-1:0] committed_count,
    input logic [FILL_COUNT_W-1:0] released_count,
    input logic                    discard_now,
    input logic [  BTIC_FILLS-1:0] fill_hit,
    input logic [     ENTRIES-1:0] entry_valid_q,
    input logic [     ENTRIES-1:0] entry_hit
);

  logic started;

  ams_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o(started)
  );

  // Shadow freshness. Nothing is stale before the first flush.
  logic [   ENTRIES-1:0] entry_fresh_q;
  logic [BTIC_FILLS-1:0] fill_fresh_q;
  logic [    FILL_W-1:0] open_slot;

  assign open_slot = FILL_W'(32'(fill_head_q) + 32'(fill_count_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_fresh_q <= '1;
      fill_fresh_q  <= '1;
    end else if (flush_any) begin
      entry_fresh_q <= '0;
      fill_fresh_q  <= '0;
    end else begin
      if (retire_write) begin
        entry_fresh_q[retire_victim] <= fill_fresh_q[fill_head_q];
      end
      if (open_now) begin
        fill_fresh_q[open_slot] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (started && rst_ni) begin
      hit_is_fresh :
      assert (!(lookup_valid_i && lookup_hit_o)
                             || (|(entry_hit & entry_fresh_q) || |(fill_hit & fill_fresh_q)));
      stale_entry_never_hits : assert (!lookup_valid_i || (entry_hit & ~entry_fresh_q) == '0);
      stale_fill_never_hits : assert (!lookup_valid_i || (fill_hit & ~fill_fresh_q) == '0);

      // Induction helpers
      valid_entry_is_fresh : assert ((entry_valid_q & ~entry_fresh_q) == '0);
      live_fill_is_fresh : assert ((fill_live_q & ~fill_fresh_q) == '0);
    end
  end

  // A redirect drops every fill whose target has not issued, so the fills
  // left after it are all released
  logic discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= 1'b0;
    end else begin
      discard_q <= discard_now;
    end
  end

  always_comb begin
    if (started && rst_ni) begin
      kept_fills_released : assert (!discard_q || (fill_live_q & ~fill_released_q) == '0);
      released_fill_committed : assert ((fill_live_q & fill_released_q & ~fill_committed_q) == '0);
    end
  end

  // Reachability
  logic flushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed_q <= 1'b0;
    end else if (flush_any) begin
      flushed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (started && rst_ni) begin
      cover_entry_hit_after_flush : cover (flushed_q && lookup_valid_i && |entry_hit);
      cover_fill_hit_after_flush : cover (flushed_q && lookup_valid_i && |fill_hit);
      cover_committed_fill_dropped : cover (discard_now && committed_count > released_count);
      cover_released_fill_kept : cover (discard_now && released_count != '0);
    end
  end

endmodule
