// Interrupt entry timing in the hart: the handler issues exactly seven cycles
// after the take or chain, and no slot freezes a cycle of the entry. After a
// stacked take a load or store there waits for the frame instead.
module ams_irq_entry_checker (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       tcm_ready_i,
    input logic       freeze_i,
    input logic       take_i,
    input logic       chain_take_i,
    input logic       slot_hold_i,
    input logic       vector_done_i,
    input logic [1:0] issue_cnt_i,
    // The first instruction is a load or store held for a stacked take's frame
    input logic       mem_held_i,
    // Vector read through fetch, the induction helpers of the entry proof
    input logic       redirect_vector_i,
    input logic       redirect_valid_i,
    input logic       if1_vector_i,
    input logic       if2_vector_i,
    input logic       if3_vector_i
);

  logic entry;

  assign entry = take_i || chain_take_i;

  // A core reset's block frees the held slot in the cycle before the hart
  // reset, which may fall inside an entry, so the checks stop with the block
  logic checks_off;
  assign checks_off = !rst_ni || !tcm_ready_i;

  entry_not_frozen :
  assert property (@(posedge clk_i) disable iff (checks_off) entry |-> !freeze_i && slot_hold_i)
  else $error("interrupt entry in a frozen cycle or without the slot hold");

  handler_issues_in_seventh_cycle :
  assert property (@(posedge clk_i) disable iff (checks_off)
    entry |=> (slot_hold_i && !freeze_i && issue_cnt_i == 2'd0) [* 6]
              ##1 (slot_hold_i && !freeze_i && (issue_cnt_i != 2'd0 || mem_held_i)))
  else $error("handler did not issue seven cycles after the interrupt entry");

  vector_read_in_third_cycle :
  assert property (@(posedge clk_i) disable iff (checks_off) entry |-> ##3 vector_done_i)
  else $error("vector table read did not finish in the third cycle after the entry");

  vector_read_needs_entry :
  assert property (@(posedge clk_i) disable iff (checks_off) vector_done_i |-> $past(entry, 3))
  else $error("vector table read finished without an entry");

  // Vector read through fetch
  vector_redirect_after_entry :
  assert property (@(posedge clk_i) disable iff (checks_off) entry |=> redirect_vector_i)
  else $error("no vector redirect in the cycle after the interrupt entry");

  vector_redirect_needs_entry :
  assert property (@(posedge clk_i) disable iff (checks_off) redirect_vector_i |-> $past(entry))
  else $error("vector redirect without an interrupt entry a cycle before");

  vector_redirect_valid :
  assert property (@(posedge clk_i) disable iff (checks_off) redirect_vector_i |-> redirect_valid_i)
  else $error("vector redirect flag without a valid redirect");

  vector_read_granted :
  assert property (@(posedge clk_i) disable iff (checks_off) !if1_vector_i)
  else $error("vector table read left waiting in IF1");

  vector_in_if2 :
  assert property (@(posedge clk_i) disable iff (checks_off) entry |-> ##2 if2_vector_i)
  else $error("vector table read not in IF2 two cycles after the entry");

  vector_in_if2_needs_entry :
  assert property (@(posedge clk_i) disable iff (checks_off) if2_vector_i |-> $past(entry, 2))
  else $error("vector table read in IF2 without an entry two cycles before");

  vector_in_if3 :
  assert property (@(posedge clk_i) disable iff (checks_off) entry |-> ##3 if3_vector_i)
  else $error("vector table read not in IF3 three cycles after the entry");

  vector_in_if3_needs_entry :
  assert property (@(posedge clk_i) disable iff (checks_off) if3_vector_i |-> $past(entry, 3))
  else $error("vector table read in IF3 without an entry three cycles before");

endmodule
