// Cover points of the interrupt controller
module ams_irq_cover
  import ams_pkg::*;
  import ams_irq_pkg::*;
#(
    parameter int unsigned NUM_IRQ = ams_pkg::NUM_IRQ_DEFAULT
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic [   NUM_IRQ-1:0]                enable_q,
    input logic [   NUM_IRQ-1:0]                pend_c0,
    input logic [   NUM_IRQ-1:0][IRQ_PRIO_W-1:0] prio_q,
    input logic [IRQ_PRIO_W-1:0]                thresh_q,
    input logic [IRQ_PRIO_W-1:0]                level_q,
    input logic [   NUM_IRQ-1:0]                request_c0,
    input logic [   NUM_IRQ-1:0]                edge_pend_q,
    input logic [   NUM_IRQ-1:0]                edge_clear,
    input logic                                 entry,
    input logic                                 pend_write,
    input logic                                 tree_live_q,
    input logic                                 flush_c0,
    input irq_cand_t                            win_c1,
    input logic                                 req_o,
    input logic                                 chain_o,
    input logic                                 mret_i,
    input logic                                 wake_o
);
  logic [IRQ_PRIO_W-1:0] top_prio;
  int unsigned           top_count;
  logic                  below_threshold;
  logic                  prio_zero;
  logic [   NUM_IRQ-1:0] entry_cleared;

  // Highest requesting priority and how many sources share it
  always_comb begin
    top_prio        = '0;
    top_count       = 0;
    below_threshold = 1'b0;
    prio_zero       = 1'b0;
    for (int unsigned source = 0; source < NUM_IRQ; source++) begin
      if (request_c0[source] && prio_q[source] > top_prio) begin
        top_prio = prio_q[source];
      end
      if (enable_q[source] && pend_c0[source] && prio_q[source] != '0
          && prio_q[source] <= thresh_q) begin
        below_threshold = 1'b1;
      end
      if (enable_q[source] && pend_c0[source] && prio_q[source] == '0) begin
        prio_zero = 1'b1;
      end
    end
    for (int unsigned source = 0; source < NUM_IRQ; source++) begin
      if (request_c0[source] && prio_q[source] == top_prio) begin
        top_count++;
      end
    end
  end

  assign entry_cleared = edge_pend_q & edge_clear;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  request_two_cycles_after_cycle0 : cover property (!req_o && $rose(|request_c0) ##2 $rose(req_o));
  priority_tie : cover property (top_count > 1);
  blocked_by_threshold : cover property (below_threshold && !(|request_c0));
  blocked_by_level :
  cover property (tree_live_q && !flush_c0 && win_c1.prio != '0 && win_c1.prio <= level_q);
  priority_zero_pending : cover property (prio_zero);
  edge_pending_cleared_by_entry : cover property (entry && (|entry_cleared));
  edge_pending_cleared_by_csr : cover property (pend_write && !entry && (|entry_cleared));
  chain_in_mret_cycle : cover property (chain_o && mret_i);
  wake_below_threshold :
  cover property (below_threshold && !(|request_c0) ##2 wake_o && !req_o);
endmodule

bind ams_irq ams_irq_cover #(.NUM_IRQ(NUM_IRQ)) u_irq_cover (.*);
