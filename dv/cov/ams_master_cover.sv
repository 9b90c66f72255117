// Cover points of the AXI4 master port
module ams_axi_master_cover
  import ams_pkg::*;
  import ams_master_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          hart_block_i,
    input periph_req_t   req_i,
    input logic          ack_i,
    input master_state_e state_q,
    input logic          aw_handshake,
    input logic          ar_handshake,
    input logic          resp_handshake,
    input logic          dropped_q,
    input periph_req_t   req_q,
    input logic    [1:0] m_axi_bresp_i,
    input logic    [1:0] m_axi_rresp_i
);
  logic [1:0] resp;

  assign resp = req_q.write ? m_axi_bresp_i : m_axi_rresp_i;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  read_sent : cover property (ar_handshake);
  write_sent : cover property (aw_handshake);
  slverr_response : cover property (resp_handshake && resp == AXI_RESP_SLVERR);
  decerr_response : cover property (resp_handshake && resp == AXI_RESP_DECERR);
  response_held_over_frozen_cycle :
  cover property (state_q == STATE_HELD && !ack_i && !hart_block_i ##1 state_q == STATE_HELD);
  response_dropped_after_hart_reset : cover property (resp_handshake && dropped_q);
  request_while_hart_blocked : cover property (state_q == STATE_IDLE && req_i.valid && hart_block_i);
endmodule

bind ams_axi_master ams_axi_master_cover u_axi_master_cover (.*);
