// Assertions on the AXI4 master port and its hart side
module ams_axi_master_checker
  import ams_pkg::*;
  import ams_master_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 hart_block_i,
    input periph_req_t          req_i,
    input periph_rsp_t          rsp_o,
    input logic                 ack_i,
    input logic                 m_axi_awvalid_o,
    input logic                 m_axi_awready_i,
    input logic          [31:0] m_axi_awaddr_o,
    input logic          [ 7:0] m_axi_awlen_o,
    input logic          [ 2:0] m_axi_awsize_o,
    input logic          [ 1:0] m_axi_awburst_o,
    input logic          [ 2:0] m_axi_awprot_o,
    input logic                 m_axi_wvalid_o,
    input logic                 m_axi_wready_i,
    input logic          [31:0] m_axi_wdata_o,
    input logic          [ 3:0] m_axi_wstrb_o,
    input logic                 m_axi_wlast_o,
    input logic                 m_axi_bvalid_i,
    input logic                 m_axi_bready_o,
    input logic                 m_axi_arvalid_o,
    input logic                 m_axi_arready_i,
    input logic          [31:0] m_axi_araddr_o,
    input logic          [ 7:0] m_axi_arlen_o,
    input logic          [ 2:0] m_axi_arsize_o,
    input logic          [ 1:0] m_axi_arburst_o,
    input logic          [ 2:0] m_axi_arprot_o,
    input logic                 m_axi_rvalid_i,
    input logic                 m_axi_rready_o,
    input master_state_e        state_q
);

  logic aw_handshake;
  logic w_handshake;
  logic ar_handshake;
  logic b_handshake;
  logic r_handshake;
  logic addr_valid;

  assign aw_handshake = m_axi_awvalid_o && m_axi_awready_i;
  assign w_handshake  = m_axi_wvalid_o && m_axi_wready_i;
  assign ar_handshake = m_axi_arvalid_o && m_axi_arready_i;
  assign b_handshake  = m_axi_bvalid_i && m_axi_bready_o;
  assign r_handshake  = m_axi_rvalid_i && m_axi_rready_o;
  assign addr_valid   = m_axi_awvalid_o || m_axi_wvalid_o || m_axi_arvalid_o;

  // Transfers started and not yet answered, counted from the bus alone
  logic [1:0] reads_open_q;
  logic [1:0] writes_open_q;
  logic       aw_seen_q;
  logic       w_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_open_q  <= '0;
      writes_open_q <= '0;
      aw_seen_q     <= 1'b0;
      w_seen_q      <= 1'b0;
    end else begin
      reads_open_q <= reads_open_q + 2'(ar_handshake) - 2'(r_handshake);
      writes_open_q <= writes_open_q + 2'(aw_handshake) - 2'(b_handshake);
      aw_seen_q <= (aw_seen_q || aw_handshake) && !b_handshake;
      w_seen_q <= (w_seen_q || w_handshake) && !b_handshake;
    end
  end

  // Nothing presented during reset. A simulation that starts with the reset
  // already low has no falling edge to clear the flops, so the check is armed
  // by the first falling edge.
  logic reset_applied;

  initial reset_applied = 1'b0;

  always @(negedge rst_ni) begin
    reset_applied <= 1'b1;
  end

  assert property (@(posedge clk_i) reset_applied && !rst_ni |->
      !addr_valid && !m_axi_rready_o && !m_axi_bready_o)
  else $error("bus active during reset");

  // Valid held until ready with a stable payload
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o &&
        $stable(
      {m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o, m_axi_awprot_o}
  ))
  else $error("AW changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o &&
        $stable(
      {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}
  ))
  else $error("W changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o &&
        $stable(
      {m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o, m_axi_arprot_o}
  ))
  else $error("AR changed before its handshake");

  // Single beats, AW and W presented together
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (m_axi_awvalid_o |-> m_axi_awlen_o == '0) and (m_axi_arvalid_o |-> m_axi_arlen_o == '0) and
    (m_axi_wvalid_o |-> m_axi_wlast_o))
  else $error("burst longer than one beat");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      m_axi_awvalid_o
  ) || $rose(
      m_axi_wvalid_o
  ) |-> m_axi_awvalid_o && m_axi_wvalid_o)
  else $error("AW and W not presented together");

  // One outstanding access: no new address while one is open or answered
  assert property (@(posedge clk_i) disable iff (!rst_ni) (reads_open_q + writes_open_q) <= 2'd1)
  else $error("more than one access outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (reads_open_q != '0) |-> !m_axi_arvalid_o && !m_axi_awvalid_o && !m_axi_wvalid_o)
  else $error("new request while a read is outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (aw_seen_q && w_seen_q) |-> !m_axi_arvalid_o && !m_axi_awvalid_o && !m_axi_wvalid_o)
  else $error("new request while a write is outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == STATE_HELD) |-> !addr_valid)
  else $error("new request while a response waits for the hart");

  // Blocked hart: no new request, nothing delivered
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hart_block_i && (state_q == STATE_IDLE) |-> !addr_valid)
  else $error("request started while the hart is blocked");

  assert property (@(posedge clk_i) disable iff (!rst_ni) hart_block_i |-> !rsp_o.valid)
  else $error("response delivered to a blocked hart");

  // The hart sees a response until it takes it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_o.valid && !ack_i && !hart_block_i |=> hart_block_i || (rsp_o.valid && $stable(
      rsp_o
  )))
  else $error("response withdrawn before the hart took it");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i |-> rsp_o.valid && req_i.valid)
  else $error("response taken without an access");

  // Responses only for an open access
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (r_handshake |-> reads_open_q != '0) and (b_handshake |-> aw_seen_q && w_seen_q))
  else $error("response without an open access");

endmodule
