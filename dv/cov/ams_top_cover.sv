// Cover points of the whole core complex
module ams_top_cover
  import ams_pkg::*;
#(
    parameter int unsigned NUM_IRQ = NUM_IRQ_DEFAULT
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic          [NUM_IRQ-1:0]  irq_i,
    input logic                         dbg_halted,
    input commit_trace_t                commit_trace
);
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  both_lanes_commit : cover property (commit_trace.lane0.valid && !commit_trace.lane0.trap
      && commit_trace.lane1.valid && !commit_trace.lane1.trap);
  lane1_exception_beside_lane0_commit : cover property (commit_trace.lane0.valid
      && !commit_trace.lane0.trap && commit_trace.lane1.valid && commit_trace.lane1.trap);
  interrupt_raised_while_halted : cover property (dbg_halted && (|(irq_i & ~$past(irq_i))));
endmodule

bind ams_top ams_top_cover #(.NUM_IRQ(NUM_IRQ)) u_top_cover (.*);
