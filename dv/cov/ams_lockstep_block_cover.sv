// Cover points of the checker side's block in the lockstep unit
module ams_lockstep_block_cover
  import ams_lockstep_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      checker_rst_ni,
    input logic      checker_block_cmp_q,
    input core_out_t checker_out_i
);
  default clocking @(posedge clk_i);
  endclocking

  // Windows of the block out of a system reset
  checker_block_window_opens : cover property (disable iff (!rst_ni) $rose(checker_block_cmp_q));
  checker_block_window_closes : cover property (disable iff (!rst_ni) $fell(checker_block_cmp_q));

  // The checker hart's reset clears a register that held a live value
  checker_clear_replaces_value : cover property (disable iff (!rst_ni)
      $fell(checker_rst_ni) && $past(checker_out_i) != blocked_out());
endmodule

bind ams_lockstep_out_line ams_lockstep_block_cover u_lockstep_block_cover (.*);
