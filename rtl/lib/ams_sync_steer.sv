// Two-flop synchronizer whose second stage is split in two. steer_i picks
// which of the two takes the first stage's sample at each edge, and the
// other takes 0, so the two outputs never disagree on a metastable sample.
module ams_sync_steer (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic async_i,
    input  logic steer_i,
    output logic sync_o,
    output logic steered_o
);

  logic meta_q;
  logic sync_q;
  logic steered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q    <= 1'b0;
      sync_q    <= 1'b0;
      steered_q <= 1'b0;
    end else begin
      meta_q    <= async_i;
      sync_q    <= meta_q && !steer_i;
      steered_q <= meta_q && steer_i;
    end
  end

  assign sync_o    = sync_q;
  assign steered_o = steered_q;

endmodule
