// Scrubber of one TCM.
// It queues one write of corrected data, loaded from the highest ranked
// corrected report while the queue is empty, and asks for the TCM until it is
// granted. A granted write to the queued word by any other requester drops
// the scrub, because that word now holds newer data.
module ams_tcm_scrub
  import ams_pkg::*;
#(
    parameter int unsigned NUM_REPORTS = 4,
    parameter int unsigned WORD_AW     = TCM_WORD_AW
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  tcm_ecc_report_t               reports_i    [NUM_REPORTS],
    input  logic                          write_valid_i,
    input  logic            [WORD_AW-1:0] write_addr_i,
    input  logic                          gnt_i,
    output tcm_req_t                      req_o
);

  logic                             valid_q;
  logic            [   WORD_AW-1:0] addr_q;
  logic            [TCM_DATA_W-1:0] data_q;
  logic            [TCM_WORD_W-1:0] word;
  // Flags and syndrome are for the capture registers
  /* verilator lint_off UNUSEDSIGNAL */
  tcm_ecc_report_t                  candidate;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             candidate_valid;
  logic                             last_write_valid_q;
  logic            [   WORD_AW-1:0] last_write_addr_q;
  logic                             load;
  logic                             written_now;
  logic                             written_before;
  logic                             drop;

  // Highest ranked corrected report
  always_comb begin
    candidate       = '0;
    candidate_valid = 1'b0;
    for (int i = NUM_REPORTS - 1; i >= 0; i--) begin
      if (reports_i[i].valid && !reports_i[i].uncorrectable) begin
        candidate       = reports_i[i];
        candidate_valid = 1'b1;
      end
    end
  end

  // A reporter reads its word up to two cycles before it reports, so a write
  // to that word in the report cycle or the one before may be newer than the
  // reported data. We skip such a report rather than write stale data.
  assign written_now    = write_valid_i && (write_addr_i == candidate.addr[WORD_AW-1:0]);
  assign written_before = last_write_valid_q && (last_write_addr_q == candidate.addr[WORD_AW-1:0]);
  assign load           = !valid_q && candidate_valid && !written_now && !written_before;

  assign drop           = valid_q && (gnt_i || (write_valid_i && write_addr_i == addr_q));

  // Queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (load || drop) begin
      valid_q <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      addr_q <= candidate.addr[WORD_AW-1:0];
      data_q <= candidate.data;
    end
  end

  // Last cycle's write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_write_valid_q <= 1'b0;
      last_write_addr_q  <= '0;
    end else begin
      last_write_valid_q <= write_valid_i;
      if (write_valid_i) begin
        last_write_addr_q <= write_addr_i;
      end
    end
  end

  ams_secded_enc u_enc (
      .data_i(data_q),
      .word_o(word)
  );

  always_comb begin
    req_o       = '0;
    req_o.req   = valid_q;
    req_o.we    = 1'b1;
    req_o.addr  = TCM_WORD_AW'(addr_q);
    req_o.wdata = word;
  end

endmodule
