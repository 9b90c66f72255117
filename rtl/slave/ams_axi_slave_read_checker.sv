// Assertions on the read channel: response queue bounds and beat order
module ams_axi_slave_read_checker
  import ams_axi_slave_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic      [1:0] count_q,
    input logic            push,
    input logic            pop,
    input logic            open_q,
    input logic            advance,
    input logic            s_axi_rvalid_o,
    input logic            s_axi_rlast_o,
    // Only the valid bit of the request matters here
    /* verilator lint_off UNUSEDSIGNAL */
    input beat_req_t       read_sched_req_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            sched_read_gnt_i
);

  localparam logic [1:0] QUEUE_DEPTH = 2'd3;

  queue_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= QUEUE_DEPTH);

  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && count_q == QUEUE_DEPTH |-> pop);

  no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0);

  beats_only_in_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    advance || read_sched_req_o.req |-> open_q);

  grant_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_read_gnt_i |-> read_sched_req_o.req);

  rlast_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axi_rvalid_o |-> !$isunknown(
      s_axi_rlast_o
  ));

endmodule
