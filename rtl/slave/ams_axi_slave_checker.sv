// Assertions on the AXI4 slave port: handshakes, burst length and TCM requests
module ams_axi_slave_checker
  import ams_pkg::*;
  import ams_axi_slave_pkg::*;
#(
    parameter int unsigned ID_W = 4
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 tcm_ready_i,
    input logic                 s_axi_awvalid_i,
    input logic                 s_axi_awready_o,
    input logic      [ID_W-1:0] s_axi_awid_i,
    input logic      [    31:0] s_axi_awaddr_i,
    input logic      [     7:0] s_axi_awlen_i,
    input logic      [     2:0] s_axi_awsize_i,
    input logic      [     1:0] s_axi_awburst_i,
    input logic                 s_axi_wvalid_i,
    input logic                 s_axi_wready_o,
    input logic      [    63:0] s_axi_wdata_i,
    input logic      [     7:0] s_axi_wstrb_i,
    input logic                 s_axi_wlast_i,
    input logic                 s_axi_bvalid_o,
    input logic                 s_axi_bready_i,
    input logic      [ID_W-1:0] s_axi_bid_o,
    input logic      [     1:0] s_axi_bresp_o,
    input logic                 s_axi_arvalid_i,
    input logic                 s_axi_arready_o,
    input logic      [ID_W-1:0] s_axi_arid_i,
    input logic      [    31:0] s_axi_araddr_i,
    input logic      [     7:0] s_axi_arlen_i,
    input logic      [     2:0] s_axi_arsize_i,
    input logic      [     1:0] s_axi_arburst_i,
    input logic                 s_axi_rvalid_o,
    input logic                 s_axi_rready_i,
    input logic      [ID_W-1:0] s_axi_rid_o,
    input logic      [    63:0] s_axi_rdata_o,
    input logic      [     1:0] s_axi_rresp_o,
    input logic                 s_axi_rlast_o,
    // Requests are checked only in the fields that matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input tcm_req_t             itcm_req_o,
    input logic                 itcm_gnt_i,
    input logic                 slot_i,
    input logic                 itcm_write_pending_o,
    input logic                 itcm_write_done_o,
    input tcm_req_t             dtcm_req_o,
    input beat_req_t            read_sched_req,
    input beat_req_t            write_sched_req,
    input logic                 read_pick,
    input logic                 write_pick,
    input logic                 sched_read_gnt,
    input logic                 sched_write_gnt
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Master side: valid held and payload stable until ready
  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_awvalid_i && !s_axi_awready_o |=> s_axi_awvalid_i
      && $stable(
      {s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i}
  ));

  w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_wvalid_i && !s_axi_wready_o |=> s_axi_wvalid_i
      && $stable(
      {s_axi_wdata_i, s_axi_wstrb_i, s_axi_wlast_i}
  ));

  ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_arvalid_i && !s_axi_arready_o |=> s_axi_arvalid_i
      && $stable(
      {s_axi_arid_i, s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i}
  ));

  // Slave side: valid held and payload stable until ready
  r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_rvalid_o && !s_axi_rready_i |=> s_axi_rvalid_o
      && $stable(
      {s_axi_rid_o, s_axi_rdata_o, s_axi_rresp_o, s_axi_rlast_o}
  ));

  b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_bvalid_o && !s_axi_bready_i |=> s_axi_bvalid_o
      && $stable(
      {s_axi_bid_o, s_axi_bresp_o}
  ));

  // Quiet in reset and before the TCMs are ready
  // We check from the second edge in reset, because a flop whose reset input
  // starts low in simulation sees no falling edge and resets at the first clock.
  quiet_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni ##1 !rst_ni |-> !s_axi_awready_o && !s_axi_wready_o && !s_axi_arready_o
      && !s_axi_bvalid_o && !s_axi_rvalid_o && !itcm_req_o.req && !dtcm_req_o.req);

  ready_needs_tcm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !tcm_ready_i |-> !s_axi_awready_o && !s_axi_wready_o && !s_axi_arready_o);

  // wlast on exactly the last beat of the burst
  logic [8:0] w_beats_q;
  logic [7:0] aw_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beats_q <= '0;
      aw_len_q  <= '0;
    end else if (s_axi_awvalid_i && s_axi_awready_o) begin
      w_beats_q <= '0;
      aw_len_q  <= s_axi_awlen_i;
    end else if (s_axi_wvalid_i && s_axi_wready_o) begin
      w_beats_q <= w_beats_q + 1'b1;
    end
  end

  wlast_on_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_wvalid_i && s_axi_wready_o |-> s_axi_wlast_i == (w_beats_q == 9'(aw_len_q)));

  // TCM requests
  one_channel_per_itcm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(read_pick && write_pick && !read_sched_req.dtcm && !write_sched_req.dtcm));

  one_channel_per_dtcm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(read_pick && write_pick && read_sched_req.dtcm && write_sched_req.dtcm));

  itcm_write_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    itcm_req_o.req && itcm_req_o.we |-> slot_i);

  itcm_write_is_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    itcm_req_o.req && itcm_req_o.we |-> itcm_write_pending_o);

  itcm_write_done_is_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    itcm_write_done_o == (itcm_req_o.req && itcm_req_o.we && itcm_gnt_i));

  // A request that loses is repeated, except an ITCM write after its slot
  read_request_repeated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_sched_req.req && !sched_read_gnt |=> read_sched_req.req
      && $stable(
      {read_sched_req.dtcm, read_sched_req.addr}
  ));

  write_request_repeated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_sched_req.req && !sched_write_gnt && (write_sched_req.dtcm || !write_sched_req.we)
      |=> write_sched_req.req
        && $stable(
      {write_sched_req.dtcm, write_sched_req.we, write_sched_req.addr}
  ));

endmodule
