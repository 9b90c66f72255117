// Assertions on the ITCM arbiter and initializer
module ams_itcm_checker
  import ams_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            hart_block_i,
    input logic            init_done_o,
    input itcm_fetch_req_t fetch_req_i,
    input logic            fetch_gnt_o,
    input tcm_req_t        data_req_i,
    input logic            data_gnt_o,
    input tcm_req_t        slave_req_i,
    input logic            slave_gnt_o,
    input tcm_req_t        scrub_req,
    input logic            scrub_gnt,
    input tcm_req_t        snoop_o
);

  localparam int unsigned COUNT_W = $clog2(TCM_INIT_CYCLES) + 1;
  localparam logic [COUNT_W-1:0] INIT_COUNT = COUNT_W'(TCM_INIT_CYCLES);

  logic [COUNT_W-1:0] cycles_q;

  // Cycles since reset, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q <= '0;
    end else if (cycles_q < INIT_COUNT) begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

  one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {fetch_gnt_o, data_gnt_o, slave_gnt_o, scrub_gnt}
  ));

  no_hart_grant_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hart_block_i |-> !fetch_gnt_o && !data_gnt_o);

  fetch_grant_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_gnt_o |-> fetch_req_i.req);

  data_grant_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_gnt_o |-> data_req_i.req);

  slave_grant_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slave_gnt_o |-> slave_req_i.req);

  scrub_grant_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_gnt |-> scrub_req.req);

  no_grant_in_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_done_o |-> !(fetch_gnt_o || data_gnt_o || slave_gnt_o || scrub_gnt));

  init_duration :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_o == (cycles_q == INIT_COUNT));

  snoop_is_granted_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_o.req == ((data_gnt_o && data_req_i.we) || (slave_gnt_o && slave_req_i.we)
                    || (scrub_gnt && scrub_req.we)));

endmodule
