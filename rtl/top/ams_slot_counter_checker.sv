// Owed slot checks
module ams_slot_counter_checker (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       hold_i,
    input logic       slot_o,
    input logic [1:0] owed_q
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // At most two owed
  owed_count_in_range :
  assert property (owed_q <= 2'd2)
  else $error("%0d slots owed", owed_q);

  no_slot_in_hold :
  assert property (hold_i |-> !slot_o)
  else $error("slot taken during a hold");

  owed_slot_taken_after_hold :
  assert property (!hold_i && (owed_q != '0) |-> slot_o)
  else $error("owed slot not taken in a cycle without the hold");

endmodule
