// Assertions on the scrubber: a scrub never writes a word that another
// requester wrote after its report
module ams_tcm_scrub_checker #(
    parameter int unsigned WORD_AW = ams_pkg::TCM_WORD_AW
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               load,
    input logic               written_now,
    input logic               valid_q,
    input logic [WORD_AW-1:0] addr_q,
    input logic               write_valid_i,
    input logic [WORD_AW-1:0] write_addr_i,
    input logic               gnt_i
);

  logic stale_q;

  // Queued word written by someone else
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= 1'b0;
    end else if (load) begin
      stale_q <= 1'b0;
    end else if (valid_q && !gnt_i && write_valid_i && write_addr_i == addr_q) begin
      stale_q <= 1'b1;
    end
  end

  no_load_over_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> !written_now);

  no_stale_scrub :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_i |-> valid_q && !stale_q);

  grant_only_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_i |-> valid_q);

endmodule
