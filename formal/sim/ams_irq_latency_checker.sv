// Interrupt controller latency: a request seen on the synchronized lines in
// cycle 0 shows on req_o in cycle 2 unless the tree is emptied
module ams_irq_latency_checker
  import ams_irq_pkg::*;
#(
    parameter int unsigned NUM_IRQ = 64
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [   NUM_IRQ-1:0]                 irq_sync_c0,
    input logic [   NUM_IRQ-1:0]                 pend_c0,
    input logic [   NUM_IRQ-1:0]                 enable_q,
    input logic [   NUM_IRQ-1:0]                 trig_q,
    input logic [   NUM_IRQ-1:0][IRQ_PRIO_W-1:0] prio_q,
    input logic [IRQ_PRIO_W-1:0]                 thresh_q,
    input logic [IRQ_PRIO_W-1:0]                 level_q,
    input logic                                  flush_c0,
    input logic                                  req_o,
    input logic [IRQ_PRIO_W-1:0]                 req_prio_o
);

  // Best enabled pending priority above the threshold in cycle 0
  logic [IRQ_PRIO_W-1:0] best_c0;

  always_comb begin
    best_c0 = '0;
    for (int unsigned s = 0; s < NUM_IRQ; s++) begin
      if (enable_q[s] && pend_c0[s] && prio_q[s] > thresh_q && prio_q[s] > best_c0) begin
        best_c0 = prio_q[s];
      end
    end
  end

  level_pending_follows_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pend_c0 & ~trig_q) == (irq_sync_c0 & ~trig_q));

  request_in_cycle_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    best_c0 > level_q && !flush_c0 ##1 !flush_c0
    |=> req_o && req_prio_o == $past(best_c0, 2));

  request_above_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_o |-> req_prio_o > level_q);

endmodule
