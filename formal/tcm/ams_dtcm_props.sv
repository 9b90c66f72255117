// DTCM ownership and initializer properties in the form the prover reads
module ams_dtcm_props
  import ams_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        hart_block_i,
    input logic                        init_done_o,
    input logic                        init_busy,
    input logic     [DTCM_WORD_AW-1:0] init_addr,
    input tcm_req_t                    data_req_i,
    input logic                        data_gnt_o,
    input tcm_req_t                    slave_req_i,
    input logic                        slave_gnt_o,
    input tcm_req_t                    scrub_req,
    input logic                        scrub_gnt
);

  localparam int unsigned COUNT_W = $clog2(TCM_INIT_CYCLES) + 1;
  localparam logic [COUNT_W-1:0] INIT_COUNT = COUNT_W'(TCM_INIT_CYCLES);

  logic started;

  ams_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o(started)
  );

  // Cycles since reset, saturating
  logic [COUNT_W-1:0] cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q <= '0;
    end else if (cycles_q < INIT_COUNT) begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

  always_comb begin
    if (started && rst_ni) begin
      // One owner, the initializer counted as a requester
      one_owner : assert ($countones({init_busy, data_gnt_o, slave_gnt_o, scrub_gnt}) <= 1);

      no_hart_grant_blocked : assert (!hart_block_i || !data_gnt_o);

      data_grant_needs_request : assert (!data_gnt_o || data_req_i.req);
      slave_grant_needs_request : assert (!slave_gnt_o || slave_req_i.req);
      scrub_grant_needs_request : assert (!scrub_gnt || scrub_req.req);

      // Initializer done after exactly TCM_INIT_CYCLES cycles
      init_duration : assert (init_done_o == (cycles_q == INIT_COUNT));
      init_done_not_busy : assert (init_done_o == !init_busy);

      // Induction helper: the address walks with the cycle count
      init_addr_follows_count : assert (!init_busy || init_addr == cycles_q[DTCM_WORD_AW-1:0]);
      init_count_in_range : assert (cycles_q <= INIT_COUNT);
    end
  end

endmodule
