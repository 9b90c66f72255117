// Free-running slot counter. The slave port owns count 15 in slot mode, and
// in strict mode too while it holds an ITCM write, because ITCM writes wait
// for a slot in both modes.
module ams_slot_counter (
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       slot_mode_i,
  input  logic       itcm_write_pending_i,
  output logic [3:0] count_o,
  output logic       slot_o
);

  localparam logic [3:0] SLOT_COUNT = 4'd15;

  logic [3:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 4'd1;
    end
  end

  assign count_o = count_q;
  assign slot_o  = (slot_mode_i || itcm_write_pending_i) && (count_q == SLOT_COUNT);

endmodule
