// Data TCM: one bank of 4096 words.
// One requester owns the bank in a cycle. After reset the initializer writes
// zero with valid check bits to every word before anything else is granted.
module ams_dtcm
  import ams_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              hart_block_i,
    output logic                              init_done_o,
    input  logic                              slot_i,
    input  tcm_req_t                          data_req_i,
    output logic                              data_gnt_o,
    input  tcm_req_t                          slave_req_i,
    output logic                              slave_gnt_o,
    output logic             [TCM_WORD_W-1:0] rdata_o,
    output tcm_req_t                          snoop_o,
    input  tcm_ecc_report_t                   data_ecc_i,
    input  tcm_ecc_report_t                   slave_ecc_i,
    output tcm_ecc_capture_t                  capture_o,
    input  logic                              capture_clear_i,
    output logic                              corrected_o
);

  localparam int unsigned NUM_REPORTS = 2;

  // Initializer
  logic                    init_busy;
  logic [DTCM_WORD_AW-1:0] init_addr;
  logic [  TCM_WORD_W-1:0] init_word;

  ams_tcm_init #(
      .WORD_AW(DTCM_WORD_AW)
  ) u_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .busy_o(init_busy),
      .addr_o(init_addr),
      .done_o(init_done_o)
  );

  ams_secded_enc u_init_enc (
      .data_i('0),
      .word_o(init_word)
  );

  // Arbiter
  tcm_req_t scrub_req;
  logic     scrub_gnt;
  logic     fetch_gnt_unused;

  ams_tcm_arb u_arb (
      .init_busy_i (init_busy),
      .slot_i      (slot_i),
      .hart_block_i(hart_block_i),
      .fetch_req_i (1'b0),
      .data_req_i  (data_req_i.req),
      .slave_req_i (slave_req_i.req),
      .scrub_req_i (scrub_req.req),
      .fetch_gnt_o (fetch_gnt_unused),
      .data_gnt_o  (data_gnt_o),
      .slave_gnt_o (slave_gnt_o),
      .scrub_gnt_o (scrub_gnt)
  );

  // One-word access of the winner
  // The winner's req bit is implied by its grant
  /* verilator lint_off UNUSEDSIGNAL */
  tcm_req_t word_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     word_gnt;

  always_comb begin
    if (data_gnt_o) begin
      word_req = data_req_i;
    end else if (slave_gnt_o) begin
      word_req = slave_req_i;
    end else begin
      word_req = scrub_req;
    end
  end

  assign word_gnt = data_gnt_o || slave_gnt_o || scrub_gnt;

  // Bank controls
  logic                    bank_en;
  logic                    bank_we;
  logic [DTCM_WORD_AW-1:0] bank_addr;
  logic [  TCM_WORD_W-1:0] bank_wdata;

  always_comb begin
    if (init_busy) begin
      bank_en    = 1'b1;
      bank_we    = 1'b1;
      bank_addr  = init_addr;
      bank_wdata = init_word;
    end else begin
      bank_en    = word_gnt;
      bank_we    = word_req.we;
      bank_addr  = word_req.addr[DTCM_WORD_AW-1:0];
      bank_wdata = word_req.wdata;
    end
  end

  ams_ram72 #(
      .WORDS(DTCM_WORDS)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (bank_en),
      .we_i   (bank_we),
      .addr_i (bank_addr),
      .wdata_i(bank_wdata),
      .rdata_o(rdata_o)
  );

  // Granted write, initializer excepted
  always_comb begin
    snoop_o = '0;
    if (word_gnt && word_req.we) begin
      snoop_o.req   = 1'b1;
      snoop_o.we    = 1'b1;
      snoop_o.addr  = word_req.addr;
      snoop_o.wdata = word_req.wdata;
    end
  end

  // Error reports, highest rank first
  tcm_ecc_report_t reports[NUM_REPORTS];

  assign reports[0] = data_ecc_i;
  assign reports[1] = slave_ecc_i;

  ams_tcm_capture #(
      .NUM_REPORTS(NUM_REPORTS)
  ) u_capture (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reports_i  (reports),
      .clear_i    (capture_clear_i),
      .capture_o  (capture_o),
      .corrected_o(corrected_o)
  );

  ams_tcm_scrub #(
      .NUM_REPORTS(NUM_REPORTS),
      .WORD_AW    (DTCM_WORD_AW)
  ) u_scrub (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .reports_i    (reports),
      .write_valid_i(snoop_o.req),
      .write_addr_i (snoop_o.addr[DTCM_WORD_AW-1:0]),
      .gnt_i        (scrub_gnt),
      .req_o        (scrub_req)
  );

endmodule
