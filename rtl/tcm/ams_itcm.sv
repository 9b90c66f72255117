// Instruction TCM: an even and an odd packet bank, split by byte address bit 3.
// One requester owns both banks in a cycle. Fetch may read one or both banks,
// every other requester reaches one word. After reset the initializer writes
// zero with valid check bits to both banks in parallel before anything else
// is granted.
module ams_itcm
  import ams_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              hart_block_i,
    output logic                              init_done_o,
    input  logic                              slot_i,
    input  itcm_fetch_req_t                   fetch_req_i,
    output logic                              fetch_gnt_o,
    input  tcm_req_t                          data_req_i,
    output logic                              data_gnt_o,
    input  tcm_req_t                          slave_req_i,
    output logic                              slave_gnt_o,
    output logic             [TCM_WORD_W-1:0] even_rdata_o,
    output logic             [TCM_WORD_W-1:0] odd_rdata_o,
    output tcm_req_t                          snoop_o,
    input  tcm_ecc_report_t                   fetch_even_ecc_i,
    input  tcm_ecc_report_t                   fetch_odd_ecc_i,
    input  tcm_ecc_report_t                   data_ecc_i,
    input  tcm_ecc_report_t                   slave_ecc_i,
    output tcm_ecc_capture_t                  capture_o,
    input  logic                              capture_clear_i,
    output logic                              corrected_o
);

  localparam int unsigned NUM_REPORTS = 4;

  // Initializer
  logic                    init_busy;
  logic [ITCM_BANK_AW-1:0] init_addr;
  logic [  TCM_WORD_W-1:0] init_word;

  ams_tcm_init #(
      .WORD_AW(ITCM_BANK_AW)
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

  ams_tcm_arb u_arb (
      .init_busy_i (init_busy),
      .slot_i      (slot_i),
      .hart_block_i(hart_block_i),
      .fetch_req_i (fetch_req_i.req),
      .data_req_i  (data_req_i.req),
      .slave_req_i (slave_req_i.req),
      .scrub_req_i (scrub_req.req),
      .fetch_gnt_o (fetch_gnt_o),
      .data_gnt_o  (data_gnt_o),
      .slave_gnt_o (slave_gnt_o),
      .scrub_gnt_o (scrub_gnt)
  );

  // One-word access of the winner
  // The winner's req bit is implied by its grant
  /* verilator lint_off UNUSEDSIGNAL */
  tcm_req_t                    word_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        word_gnt;
  logic     [ITCM_BANK_AW-1:0] word_bank_addr;
  logic                        word_odd;

  always_comb begin
    if (data_gnt_o) begin
      word_req = data_req_i;
    end else if (slave_gnt_o) begin
      word_req = slave_req_i;
    end else begin
      word_req = scrub_req;
    end
  end

  assign word_gnt       = data_gnt_o || slave_gnt_o || scrub_gnt;
  assign word_odd       = word_req.addr[0];
  assign word_bank_addr = word_req.addr[ITCM_WORD_AW-1:1];

  // Bank controls
  logic                    even_en;
  logic                    even_we;
  logic [ITCM_BANK_AW-1:0] even_addr;
  logic [  TCM_WORD_W-1:0] even_wdata;
  logic                    odd_en;
  logic                    odd_we;
  logic [ITCM_BANK_AW-1:0] odd_addr;
  logic [  TCM_WORD_W-1:0] odd_wdata;

  always_comb begin
    if (init_busy) begin
      even_en    = 1'b1;
      even_we    = 1'b1;
      even_addr  = init_addr;
      even_wdata = init_word;
      odd_en     = 1'b1;
      odd_we     = 1'b1;
      odd_addr   = init_addr;
      odd_wdata  = init_word;
    end else if (fetch_gnt_o) begin
      even_en    = fetch_req_i.even_en;
      even_we    = 1'b0;
      even_addr  = fetch_req_i.even_addr;
      even_wdata = word_req.wdata;
      odd_en     = fetch_req_i.odd_en;
      odd_we     = 1'b0;
      odd_addr   = fetch_req_i.odd_addr;
      odd_wdata  = word_req.wdata;
    end else begin
      // Each write enable is qualified by its own bank, although the macros
      // ignore it without their enable, so that the two late nets stay apart
      // and each drives half the macros.
      even_en    = word_gnt && !word_odd;
      even_we    = word_req.we && !word_odd;
      even_addr  = word_bank_addr;
      even_wdata = word_req.wdata;
      odd_en     = word_gnt && word_odd;
      odd_we     = word_req.we && word_odd;
      odd_addr   = word_bank_addr;
      odd_wdata  = word_req.wdata;
    end
  end

  ams_ram72 #(
      .WORDS(ITCM_BANK_WORDS)
  ) u_ram_even (
      .clk_i  (clk_i),
      .en_i   (even_en),
      .we_i   (even_we),
      .addr_i (even_addr),
      .wdata_i(even_wdata),
      .rdata_o(even_rdata_o)
  );

  ams_ram72 #(
      .WORDS(ITCM_BANK_WORDS)
  ) u_ram_odd (
      .clk_i  (clk_i),
      .en_i   (odd_en),
      .we_i   (odd_we),
      .addr_i (odd_addr),
      .wdata_i(odd_wdata),
      .rdata_o(odd_rdata_o)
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
  assign reports[1] = fetch_even_ecc_i;
  assign reports[2] = fetch_odd_ecc_i;
  assign reports[3] = slave_ecc_i;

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
      .WORD_AW    (ITCM_WORD_AW)
  ) u_scrub (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .reports_i    (reports),
      .write_valid_i(snoop_o.req),
      .write_addr_i (snoop_o.addr[ITCM_WORD_AW-1:0]),
      .gnt_i        (scrub_gnt),
      .req_o        (scrub_req)
  );

endmodule
