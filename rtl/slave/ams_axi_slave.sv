// AXI4 slave port into both TCMs, for DMA and boot loading.
// A read channel and a write channel each keep one burst open and ask for one
// TCM word at a time. A small scheduler passes both requests on when they
// target different TCMs, and otherwise lets them take turns, except that the
// write channel's ITCM access goes first because it can use only a slot.
// Error reports of both channels are registered once per TCM.
module ams_axi_slave
  import ams_pkg::*;
  import ams_axi_slave_pkg::*;
#(
    parameter int unsigned ID_W = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tcm_ready_i,

    // AXI4 slave
    input  logic            s_axi_awvalid_i,
    output logic            s_axi_awready_o,
    input  logic [ID_W-1:0] s_axi_awid_i,
    input  logic [    31:0] s_axi_awaddr_i,
    input  logic [     7:0] s_axi_awlen_i,
    input  logic [     2:0] s_axi_awsize_i,
    input  logic [     1:0] s_axi_awburst_i,
    // Exclusive accesses are served as normal ones, and cache and protection are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            s_axi_awlock_i,
    input  logic [     3:0] s_axi_awcache_i,
    input  logic [     2:0] s_axi_awprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            s_axi_wvalid_i,
    output logic            s_axi_wready_o,
    input  logic [    63:0] s_axi_wdata_i,
    input  logic [     7:0] s_axi_wstrb_i,
    // The beat count comes from awlen
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            s_axi_wlast_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            s_axi_bvalid_o,
    input  logic            s_axi_bready_i,
    output logic [ID_W-1:0] s_axi_bid_o,
    output logic [     1:0] s_axi_bresp_o,
    input  logic            s_axi_arvalid_i,
    output logic            s_axi_arready_o,
    input  logic [ID_W-1:0] s_axi_arid_i,
    input  logic [    31:0] s_axi_araddr_i,
    input  logic [     7:0] s_axi_arlen_i,
    input  logic [     2:0] s_axi_arsize_i,
    input  logic [     1:0] s_axi_arburst_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            s_axi_arlock_i,
    input  logic [     3:0] s_axi_arcache_i,
    input  logic [     2:0] s_axi_arprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            s_axi_rvalid_o,
    input  logic            s_axi_rready_i,
    output logic [ID_W-1:0] s_axi_rid_o,
    output logic [    63:0] s_axi_rdata_o,
    output logic [     1:0] s_axi_rresp_o,
    output logic            s_axi_rlast_o,

    // ITCM requester
    output tcm_req_t               itcm_req_o,
    input  logic                   itcm_gnt_i,
    input  logic            [71:0] itcm_even_rdata_i,
    input  logic            [71:0] itcm_odd_rdata_i,
    input  tcm_req_t               itcm_snoop_i,
    output tcm_ecc_report_t        itcm_ecc_o,
    input  logic                   slot_i,
    output logic                   itcm_write_pending_o,
    output logic                   itcm_write_done_o,

    // DTCM requester
    output tcm_req_t               dtcm_req_o,
    input  logic                   dtcm_gnt_i,
    input  logic            [71:0] dtcm_rdata_i,
    input  tcm_req_t               dtcm_snoop_i,
    output tcm_ecc_report_t        dtcm_ecc_o
);

  // Channels
  beat_req_t       read_sched_req;
  beat_req_t       write_sched_req;
  logic            sched_read_gnt;
  logic            sched_write_gnt;
  tcm_ecc_report_t read_ecc;
  logic            read_ecc_dtcm;
  tcm_ecc_report_t write_ecc;
  logic            write_ecc_dtcm;

  ams_axi_slave_read #(
      .ID_W(ID_W)
  ) u_read (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tcm_ready_i      (tcm_ready_i),
      .s_axi_arvalid_i  (s_axi_arvalid_i),
      .s_axi_arready_o  (s_axi_arready_o),
      .s_axi_arid_i     (s_axi_arid_i),
      .s_axi_araddr_i   (s_axi_araddr_i),
      .s_axi_arlen_i    (s_axi_arlen_i),
      .s_axi_arsize_i   (s_axi_arsize_i),
      .s_axi_arburst_i  (s_axi_arburst_i),
      .s_axi_rvalid_o   (s_axi_rvalid_o),
      .s_axi_rready_i   (s_axi_rready_i),
      .s_axi_rid_o      (s_axi_rid_o),
      .s_axi_rdata_o    (s_axi_rdata_o),
      .s_axi_rresp_o    (s_axi_rresp_o),
      .s_axi_rlast_o    (s_axi_rlast_o),
      .read_sched_req_o (read_sched_req),
      .sched_read_gnt_i (sched_read_gnt),
      .itcm_even_rdata_i(itcm_even_rdata_i),
      .itcm_odd_rdata_i (itcm_odd_rdata_i),
      .dtcm_rdata_i     (dtcm_rdata_i),
      .read_ecc_o       (read_ecc),
      .read_ecc_dtcm_o  (read_ecc_dtcm)
  );

  ams_axi_slave_write #(
      .ID_W(ID_W)
  ) u_write (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .tcm_ready_i         (tcm_ready_i),
      .slot_i              (slot_i),
      .s_axi_awvalid_i     (s_axi_awvalid_i),
      .s_axi_awready_o     (s_axi_awready_o),
      .s_axi_awid_i        (s_axi_awid_i),
      .s_axi_awaddr_i      (s_axi_awaddr_i),
      .s_axi_awlen_i       (s_axi_awlen_i),
      .s_axi_awsize_i      (s_axi_awsize_i),
      .s_axi_awburst_i     (s_axi_awburst_i),
      .s_axi_wvalid_i      (s_axi_wvalid_i),
      .s_axi_wready_o      (s_axi_wready_o),
      .s_axi_wdata_i       (s_axi_wdata_i),
      .s_axi_wstrb_i       (s_axi_wstrb_i),
      .s_axi_bvalid_o      (s_axi_bvalid_o),
      .s_axi_bready_i      (s_axi_bready_i),
      .s_axi_bid_o         (s_axi_bid_o),
      .s_axi_bresp_o       (s_axi_bresp_o),
      .write_sched_req_o   (write_sched_req),
      .sched_write_gnt_i   (sched_write_gnt),
      .itcm_even_rdata_i   (itcm_even_rdata_i),
      .itcm_odd_rdata_i    (itcm_odd_rdata_i),
      .dtcm_rdata_i        (dtcm_rdata_i),
      .itcm_snoop_i        (itcm_snoop_i),
      .dtcm_snoop_i        (dtcm_snoop_i),
      .write_ecc_o         (write_ecc),
      .write_ecc_dtcm_o    (write_ecc_dtcm),
      .itcm_write_pending_o(itcm_write_pending_o),
      .itcm_write_done_o   (itcm_write_done_o)
  );

  // Beat scheduler
  logic contest;
  logic write_turn_q;
  logic write_first;
  logic read_pick;
  logic write_pick;
  logic read_tcm_gnt;
  logic write_tcm_gnt;

  assign contest     = read_sched_req.req && write_sched_req.req
                       && (read_sched_req.dtcm == write_sched_req.dtcm);
  assign write_first = write_turn_q || !write_sched_req.dtcm;
  assign read_pick = read_sched_req.req && !(contest && write_first);
  assign write_pick = write_sched_req.req && !(contest && !write_first);

  function automatic tcm_req_t tcm_request(logic we, logic [TCM_WORD_AW-1:0] addr,
                                           logic [TCM_WORD_W-1:0] wdata);
    tcm_req_t request;
    request.req   = 1'b1;
    request.we    = we;
    request.addr  = addr;
    request.wdata = wdata;
    return request;
  endfunction

  always_comb begin
    itcm_req_o = '0;
    dtcm_req_o = '0;
    if (read_pick) begin
      if (read_sched_req.dtcm) begin
        dtcm_req_o = tcm_request(read_sched_req.we, read_sched_req.addr, read_sched_req.wdata);
      end else begin
        itcm_req_o = tcm_request(read_sched_req.we, read_sched_req.addr, read_sched_req.wdata);
      end
    end
    if (write_pick) begin
      if (write_sched_req.dtcm) begin
        dtcm_req_o = tcm_request(write_sched_req.we, write_sched_req.addr, write_sched_req.wdata);
      end else begin
        itcm_req_o = tcm_request(write_sched_req.we, write_sched_req.addr, write_sched_req.wdata);
      end
    end
  end

  assign read_tcm_gnt    = read_sched_req.dtcm ? dtcm_gnt_i : itcm_gnt_i;
  assign write_tcm_gnt   = write_sched_req.dtcm ? dtcm_gnt_i : itcm_gnt_i;
  assign sched_read_gnt  = read_pick && read_tcm_gnt;
  assign sched_write_gnt = write_pick && write_tcm_gnt;

  // The loser of a granted contest goes first next time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_turn_q <= 1'b0;
    end else if (contest && (sched_read_gnt || sched_write_gnt)) begin
      write_turn_q <= sched_read_gnt;
    end
  end

  // Error reports, one cycle after the word returns
  tcm_ecc_report_t itcm_ecc_q;
  tcm_ecc_report_t dtcm_ecc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itcm_ecc_q <= '0;
      dtcm_ecc_q <= '0;
    end else begin
      itcm_ecc_q <= '0;
      dtcm_ecc_q <= '0;
      if (read_ecc.valid) begin
        if (read_ecc_dtcm) begin
          dtcm_ecc_q <= read_ecc;
        end else begin
          itcm_ecc_q <= read_ecc;
        end
      end
      if (write_ecc.valid) begin
        if (write_ecc_dtcm) begin
          dtcm_ecc_q <= write_ecc;
        end else begin
          itcm_ecc_q <= write_ecc;
        end
      end
    end
  end

  assign itcm_ecc_o = itcm_ecc_q;
  assign dtcm_ecc_o = dtcm_ecc_q;

endmodule
