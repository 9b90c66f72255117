// AXI4 master port for peripheral loads and stores.
// The hart presents one access from WB, and the port sends it as a single
// beat (AW and W together for a store) and offers the response back until WB
// takes it. The port runs on the system reset, so a transfer outstanding
// when the hart's reset asserts still completes on the bus and its response
// is dropped.
module ams_axi_master
  import ams_pkg::*;
  import ams_master_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic hart_block_i,

    // Hart side
    input  periph_req_t req_i,
    output periph_rsp_t rsp_o,
    input  logic        ack_i,

    // AXI4 master
    output logic        m_axi_awvalid_o,
    input  logic        m_axi_awready_i,
    output logic [ 0:0] m_axi_awid_o,
    output logic [31:0] m_axi_awaddr_o,
    output logic [ 7:0] m_axi_awlen_o,
    output logic [ 2:0] m_axi_awsize_o,
    output logic [ 1:0] m_axi_awburst_o,
    output logic        m_axi_awlock_o,
    output logic [ 3:0] m_axi_awcache_o,
    output logic [ 2:0] m_axi_awprot_o,
    output logic        m_axi_wvalid_o,
    input  logic        m_axi_wready_i,
    output logic [31:0] m_axi_wdata_o,
    output logic [ 3:0] m_axi_wstrb_o,
    output logic        m_axi_wlast_o,
    input  logic        m_axi_bvalid_i,
    output logic        m_axi_bready_o,
    // Single ID and single beat: the response ID and rlast carry nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 0:0] m_axi_bid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ 1:0] m_axi_bresp_i,
    output logic        m_axi_arvalid_o,
    input  logic        m_axi_arready_i,
    output logic [ 0:0] m_axi_arid_o,
    output logic [31:0] m_axi_araddr_o,
    output logic [ 7:0] m_axi_arlen_o,
    output logic [ 2:0] m_axi_arsize_o,
    output logic [ 1:0] m_axi_arburst_o,
    output logic        m_axi_arlock_o,
    output logic [ 3:0] m_axi_arcache_o,
    output logic [ 2:0] m_axi_arprot_o,
    input  logic        m_axi_rvalid_i,
    output logic        m_axi_rready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 0:0] m_axi_rid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [31:0] m_axi_rdata_i,
    input  logic [ 1:0] m_axi_rresp_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        m_axi_rlast_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef struct packed {
    logic        error;
    logic [31:0] rdata;
  } held_rsp_t;

  master_state_e state_q;
  master_state_e state_d;
  periph_req_t   req_q;
  logic          aw_done_q;
  logic          w_done_q;
  logic          dropped_q;
  held_rsp_t     held_q;

  // The valid bit of the selected payload is not used
  /* verilator lint_off UNUSEDSIGNAL */
  periph_req_t   current;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          launch;
  logic          addr_phase;
  logic          aw_handshake;
  logic          w_handshake;
  logic          ar_handshake;
  logic          addr_done;
  logic          resp_handshake;
  logic          resp_error;
  logic          deliver;

  function automatic logic is_error(logic [1:0] resp);
    return (resp == AXI_RESP_SLVERR) || (resp == AXI_RESP_DECERR);
  endfunction

  // Request
  assign launch = (state_q == STATE_IDLE) && req_i.valid && !hart_block_i;
  assign current = (state_q == STATE_IDLE) ? req_i : req_q;
  assign addr_phase = launch || (state_q == STATE_ADDR);

  assign m_axi_awvalid_o = addr_phase && current.write && !aw_done_q;
  assign m_axi_wvalid_o = addr_phase && current.write && !w_done_q;
  assign m_axi_arvalid_o = addr_phase && !current.write;

  assign aw_handshake = m_axi_awvalid_o && m_axi_awready_i;
  assign w_handshake = m_axi_wvalid_o && m_axi_wready_i;
  assign ar_handshake = m_axi_arvalid_o && m_axi_arready_i;
  assign addr_done    = current.write ? ((aw_done_q || aw_handshake) && (w_done_q || w_handshake))
                                      : ar_handshake;

  // Address and write channels
  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = current.addr;
  assign m_axi_awlen_o = '0;
  assign m_axi_awsize_o = {1'b0, current.size};
  assign m_axi_awburst_o = AXI_BURST_INCR;
  assign m_axi_awlock_o = 1'b0;
  assign m_axi_awcache_o = '0;
  assign m_axi_awprot_o = {2'b00, current.priv_m};
  assign m_axi_wdata_o = current.wdata;
  assign m_axi_wstrb_o = current.wstrb;
  assign m_axi_wlast_o = 1'b1;
  assign m_axi_arid_o = '0;
  assign m_axi_araddr_o = current.addr;
  assign m_axi_arlen_o = '0;
  assign m_axi_arsize_o = {1'b0, current.size};
  assign m_axi_arburst_o = AXI_BURST_INCR;
  assign m_axi_arlock_o = 1'b0;
  assign m_axi_arcache_o = '0;
  assign m_axi_arprot_o = {2'b00, current.priv_m};

  // Response
  assign m_axi_rready_o = (state_q == STATE_RESP) && !req_q.write;
  assign m_axi_bready_o = (state_q == STATE_RESP) && req_q.write;

  assign resp_handshake = req_q.write ? (m_axi_bvalid_i && m_axi_bready_o)
                                      : (m_axi_rvalid_i && m_axi_rready_o);
  assign resp_error = is_error(req_q.write ? m_axi_bresp_i : m_axi_rresp_i);

  // A response reaches the hart only if no hart reset came since the launch
  assign deliver = resp_handshake && !dropped_q && !hart_block_i;

  // The response reaches the hart from a register, one cycle after the
  // handshake, to keep the bus inputs off the pipeline's stage enables.
  always_comb begin
    rsp_o = '0;
    if (state_q == STATE_HELD) begin
      rsp_o.valid = !hart_block_i;
      rsp_o.error = held_q.error;
      rsp_o.rdata = held_q.rdata;
    end
  end

  // State
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      STATE_IDLE: begin
        if (launch) begin
          state_d = addr_done ? STATE_RESP : STATE_ADDR;
        end
      end
      STATE_ADDR: begin
        if (addr_done) begin
          state_d = STATE_RESP;
        end
      end
      STATE_RESP: begin
        if (resp_handshake) begin
          state_d = deliver ? STATE_HELD : STATE_IDLE;
        end
      end
      default: begin
        if (ack_i || hart_block_i) begin
          state_d = STATE_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= STATE_IDLE;
      req_q     <= '0;
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
      dropped_q <= 1'b0;
      held_q    <= '0;
    end else begin
      state_q <= state_d;

      if (launch) begin
        req_q <= req_i;
      end

      if (addr_phase) begin
        aw_done_q <= !addr_done && (aw_done_q || aw_handshake);
        w_done_q  <= !addr_done && (w_done_q || w_handshake);
      end

      // The hart's reset drops the transfer in flight, not the transfer
      if (state_d == STATE_IDLE) begin
        dropped_q <= 1'b0;
      end else if (hart_block_i && (state_q != STATE_IDLE)) begin
        dropped_q <= 1'b1;
      end

      if (resp_handshake) begin
        held_q <= '{error: resp_error, rdata: m_axi_rdata_i};
      end
    end
  end

endmodule
