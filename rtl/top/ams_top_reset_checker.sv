// Main hart outputs still at the edge at which the hart reset asserts
module ams_top_reset_checker
  import ams_pkg::*;
#(
    parameter int unsigned NUM_IRQ = NUM_IRQ_DEFAULT
) (
    input logic                                      clk_i,
    input logic                                      sys_rst_n,
    input logic                                      hart_rst_n,
    input ams_lockstep_pkg::core_out_t               main_out,
    input logic                        [NUM_IRQ-1:0] irq
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!sys_rst_n); outputs_still_at_reset_edge :
  assert property ($fell(hart_rst_n) |-> $stable(main_out) && $stable(irq))
  else $error("main hart output moved at the edge at which its reset asserted");

endmodule
