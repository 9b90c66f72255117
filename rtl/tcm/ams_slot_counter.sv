// Free-running slot counter. The slave port owns count 15 in slot mode, and
// in strict mode too while it holds an ITCM write, because ITCM writes wait
// for a slot in both modes. A slot that falls while hold_i is high (an
// interrupt entry or tail chain) is moved to the first cycle after the hold,
// and the count runs on unchanged.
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

  logic [3:0] count_q;
  logic       slot_due;
  logic       deferred_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 4'd1;
    end
  end

  assign slot_due = (slot_mode_i || itcm_write_pending_i) && (count_q == SLOT_COUNT);

  // Held-off slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deferred_q <= 1'b0;
    end else if (hold_i) begin
      deferred_q <= deferred_q || slot_due;
    end else begin
      deferred_q <= 1'b0;
    end
  end

  assign count_o = count_q;
  assign slot_o  = !hold_i && (slot_due || deferred_q);

endmodule
