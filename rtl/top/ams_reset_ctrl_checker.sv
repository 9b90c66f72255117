// Block and hart reset order
module ams_reset_ctrl_checker (
    input logic clk_i,
    input logic sys_rst_n,
    input logic hart_rst_no,
    input logic hart_block_o,
    input logic core_run_q,
    input logic core_run_held_q
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!sys_rst_n); block_before_reset :
  assert property ($fell(hart_rst_no) |-> $past(hart_block_o))
  else $error("hart reset asserted without a block in the cycle before");

  // The block is the NAND of core_run_q and the reset, so core_run_q must stay
  // low on both sides of the edge at which the reset asserts
  run_low_across_reset_edge :
  assert property ($fell(hart_rst_no) |-> !core_run_q && $past(!core_run_q))
  else $error("block term moved at the edge at which the hart reset asserts");

  reset_one_cycle_after_block :
  assert property ($rose(hart_block_o) |=> !hart_rst_no)
  else $error("hart reset not asserted one cycle after the block");

  block_through_reset :
  assert property (!hart_rst_no |-> hart_block_o)
  else $error("block low while the hart is in reset");

  block_ends_with_release :
  assert property ($fell(hart_block_o) |-> $rose(hart_rst_no))
  else $error("block released apart from the hart reset");

  one_second_flop :
  assert property (!(core_run_q && core_run_held_q))
  else $error("both second synchronizer flops set");

endmodule
