// Interrupt controller latency in the form the prover reads. A source seen
// on the synchronized lines in cycle 0 is requested from flops in cycle 2,
// unless an entry, mret, exception or controller CSR write empties the tree
// first.
module ams_irq_props
  import ams_pkg::*;
  import ams_irq_pkg::*;
#(
    parameter int unsigned NUM_IRQ = 8
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [   NUM_IRQ-1:0]                 irq_i,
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

  logic started;

  ams_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o(started)
  );

  // Reset once, at the start
  always_comb begin
    if (started) assume (rst_ni);
  end

  // Cycle 0 candidates and their best priority, one and two cycles back
  logic [IRQ_PRIO_W-1:0] best_c0;
  logic [IRQ_PRIO_W-1:0] best_q1;
  logic [IRQ_PRIO_W-1:0] best_q2;
  logic                  above_level_q1;
  logic                  above_level_q2;
  logic                  live_q1;
  logic                  live_q2;

  always_comb begin
    best_c0 = '0;
    for (int unsigned s = 0; s < NUM_IRQ; s++) begin
      if (enable_q[s] && pend_c0[s] && prio_q[s] > thresh_q && prio_q[s] > best_c0) begin
        best_c0 = prio_q[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_q1        <= '0;
      best_q2        <= '0;
      above_level_q1 <= 1'b0;
      above_level_q2 <= 1'b0;
      live_q1        <= 1'b0;
      live_q2        <= 1'b0;
    end else begin
      best_q1        <= best_c0;
      best_q2        <= best_q1;
      above_level_q1 <= best_c0 > level_q;
      above_level_q2 <= above_level_q1;
      live_q1        <= !flush_c0;
      live_q2        <= live_q1 && !flush_c0;
    end
  end

  always_comb begin
    if (started && rst_ni) begin
      level_pending_follows_line : assert ((pend_c0 & ~trig_q) == (irq_i & ~trig_q));
      request_in_cycle_two :
      assert (!(live_q2 && above_level_q2) || (req_o && req_prio_o == best_q2));
      request_above_level : assert (!req_o || req_prio_o > level_q);
    end
  end

  // Reachability
  always_ff @(posedge clk_i) begin
    if (started && rst_ni) begin
      cover_request : cover (live_q2 && above_level_q2 && req_o);
    end
  end

endmodule
