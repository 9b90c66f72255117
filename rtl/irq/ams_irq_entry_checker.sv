// Interrupt entry timing in the hart: the handler issues exactly seven cycles
// after the take or chain, and no slot freezes a cycle of the entry
module ams_irq_entry_checker (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       freeze_i,
    input logic       take_i,
    input logic       chain_take_i,
    input logic       slot_hold_i,
    input logic       vector_done_i,
    input logic [1:0] issue_cnt_i
);

  logic entry;

  assign entry = take_i || chain_take_i;

  assert property (@(posedge clk_i) disable iff (!rst_ni) entry |-> !freeze_i && slot_hold_i)
  else $error("interrupt entry in a frozen cycle or without the slot hold");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    entry |=> (slot_hold_i && !freeze_i && issue_cnt_i == 2'd0) [* 6]
              ##1 (slot_hold_i && !freeze_i && issue_cnt_i != 2'd0))
  else $error("handler did not issue seven cycles after the interrupt entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) entry |-> ##3 vector_done_i)
  else $error("vector table read did not finish in the third cycle after the entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) vector_done_i |-> $past(entry, 3))
  else $error("vector table read finished without an entry");

endmodule
