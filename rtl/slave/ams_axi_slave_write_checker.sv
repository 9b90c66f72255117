// Assertions on the write channel: one read per partial beat, writes in slots
module ams_axi_slave_write_checker
  import ams_pkg::*;
  import ams_axi_slave_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              slot_i,
    // Requests are checked only in the fields that matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input beat_req_t         write_sched_req_o,
    input logic              sched_write_gnt_i,
    input logic              head_valid,
    input logic              full,
    input logic              empty_strobe,
    input beat_state_e       state_q,
    input logic        [1:0] count_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic read_request;

  assign read_request = write_sched_req_o.req && !write_sched_req_o.we;

  // A partial beat reads once, then only writes
  no_second_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == BEAT_WRITE |-> !read_request);

  read_follows_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == BEAT_READ |-> $past(
      read_request && sched_write_gnt_i
  ));

  nothing_in_return_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == BEAT_READ |-> !write_sched_req_o.req ##1 state_q != BEAT_READ);

  full_beat_never_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == BEAT_ISSUE && head_valid && full |-> !read_request);

  empty_beat_no_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == BEAT_ISSUE && head_valid && empty_strobe |-> !write_sched_req_o.req);

  itcm_write_only_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_sched_req_o.req && write_sched_req_o.we && !write_sched_req_o.dtcm |-> slot_i);

  queue_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= 2'd2);

endmodule
