// Free-running slot counter. The slave port owns count 15 in slot mode, and
// in strict mode too while it holds an ITCM write, because ITCM writes wait
// for a slot in both modes. A slot that falls while hold_i is high (an
// interrupt entry, a tail chain, a stacked entry or a stacked mret) is owed,
// and owed slots are taken one a cycle from the first cycle without the
// hold. The count runs on unchanged meanwhile.
module ams_slot_counter (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       slot_mode_i,
    input  logic       itcm_write_pending_i,
    input  logic       hold_i = 1'b0,
    output logic [3:0] count_o,
    output logic       slot_o
);

  localparam logic [3:0] SLOT_COUNT = 4'd15;
  localparam int unsigned OWED_W = 2;

  logic [       3:0] count_q;
  logic              slot_due;
  logic [OWED_W-1:0] owed_q;
  logic              owed_taken;
  logic              owed_added;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 4'd1;
    end
  end

  assign slot_due   = (slot_mode_i || itcm_write_pending_i) && (count_q == SLOT_COUNT);

  // Owed slots. A slot that falls while owed ones are being taken joins the
  // end of the line, so none is merged or lost.
  assign owed_taken = !hold_i && (owed_q != '0);
  assign owed_added = slot_due && (hold_i || (owed_q != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (owed_taken != owed_added) begin
      owed_q <= owed_added ? owed_q + 1'b1 : owed_q - 1'b1;
    end
  end

  assign count_o = count_q;
  assign slot_o  = !hold_i && (slot_due || (owed_q != '0));

endmodule
