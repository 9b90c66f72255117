// The hart: fetch unit and back end.
// Fetch runs ahead of issue into its queue, and the back end applies the
// release rule, so the timing seen at commit follows the program alone.
module ams_core #(
  parameter int unsigned BTIC_ENTRIES      = ams_pkg::BTIC_ENTRIES_DEFAULT,
  parameter int unsigned FETCH_QUEUE_DEPTH = ams_pkg::FETCH_QUEUE_DEPTH_DEFAULT,
  parameter int unsigned NUM_IRQ           = ams_pkg::NUM_IRQ_DEFAULT
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           tcm_ready_i,
  input  logic                           freeze_i,
  input  logic [31:0]                    boot_addr_i,
  input  logic [31:0]                    hart_id_i,

  // ITCM
  output ams_pkg::itcm_fetch_req_t       itcm_fetch_req_o,
  input  logic                           itcm_fetch_gnt_i,
  output ams_pkg::tcm_req_t              itcm_data_req_o,
  input  logic                           itcm_data_gnt_i,
  input  logic [ams_pkg::TCM_WORD_W-1:0] itcm_even_rdata_i,
  input  logic [ams_pkg::TCM_WORD_W-1:0] itcm_odd_rdata_i,
  input  ams_pkg::tcm_req_t              itcm_snoop_i,
  output ams_pkg::tcm_ecc_report_t       itcm_fetch_even_ecc_o,
  output ams_pkg::tcm_ecc_report_t       itcm_fetch_odd_ecc_o,
  output ams_pkg::tcm_ecc_report_t       itcm_data_ecc_o,

  // DTCM
  output ams_pkg::tcm_req_t              dtcm_data_req_o,
  input  logic                           dtcm_data_gnt_i,
  input  logic [ams_pkg::TCM_WORD_W-1:0] dtcm_rdata_i,
  input  ams_pkg::tcm_req_t              dtcm_snoop_i,
  output ams_pkg::tcm_ecc_report_t       dtcm_data_ecc_o,

  // TCM control and status
  output logic                           arb_slot_mode_o,
  input  logic [3:0]                     slot_count_i,
  input  ams_pkg::tcm_ecc_capture_t      itcm_capture_i,
  input  ams_pkg::tcm_ecc_capture_t      dtcm_capture_i,
  output logic                           itcm_capture_clear_o,
  output logic                           dtcm_capture_clear_o,
  input  logic [1:0]                     ecc_corrected_i,

  // Slave write into ITCM, until the slave port drives it
  input  logic                           itcm_slave_write_i = 1'b0,

  // Status and trace
  output logic                           sleep_o,
  output logic                           ecc_uncorrectable_o,
  output ams_pkg::commit_trace_t         commit_trace_o
);

  import ams_pkg::*;
  import ams_fetch_pkg::*;

  localparam int unsigned BTIC_INDEX_W = $clog2(BTIC_ENTRIES);

  fetch_instr_t [1:0]              fetch_id_instr;
  logic [1:0]                      id_fetch_issue_cnt;
  fetch_redirect_t                 backend_fetch_redirect;
  btic_notice_t                    backend_fetch_btic_notice;
  logic [BTIC_INDEX_W-1:0]         backend_fetch_btic_index;
  logic                            backend_fetch_btic_we;
  logic [31:0]                     backend_fetch_btic_wdata;
  logic [31:0]                     fetch_backend_btic_rdata;

  // Execute check of BTIC hits, until the PMP is wired
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BTIC_PACKETS-1:0]         fetch_pmp_btic_valid;
  packet_addr_t [BTIC_PACKETS-1:0] fetch_pmp_btic_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BTIC_PACKETS-1:0]         pmp_fetch_btic_fault;

  assign pmp_fetch_btic_fault = '0;

  ams_fetch #(
    .FETCH_QUEUE_DEPTH(FETCH_QUEUE_DEPTH),
    .BTIC_ENTRIES     (BTIC_ENTRIES)
  ) u_fetch (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .freeze_i         (freeze_i),
    .redirect_i       (backend_fetch_redirect),
    .itcm_req_o       (itcm_fetch_req_o),
    .itcm_gnt_i       (itcm_fetch_gnt_i),
    .itcm_even_rdata_i(itcm_even_rdata_i),
    .itcm_odd_rdata_i (itcm_odd_rdata_i),
    .ecc_even_o       (itcm_fetch_even_ecc_o),
    .ecc_odd_o        (itcm_fetch_odd_ecc_o),
    .id_instr_o       (fetch_id_instr),
    .id_issue_cnt_i   (id_fetch_issue_cnt),
    .btic_notice_i    (backend_fetch_btic_notice),
    .slave_flush_i    (itcm_slave_write_i),
    .btic_csr_index_i (backend_fetch_btic_index),
    .btic_csr_we_i    (backend_fetch_btic_we),
    .btic_csr_wdata_i (backend_fetch_btic_wdata),
    .btic_csr_rdata_o (fetch_backend_btic_rdata),
    .btic_check_valid_o(fetch_pmp_btic_valid),
    .btic_check_addr_o(fetch_pmp_btic_addr),
    .btic_check_fault_i(pmp_fetch_btic_fault)
  );

  ams_backend #(
    .BTIC_ENTRIES(BTIC_ENTRIES)
  ) u_backend (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .freeze_i            (freeze_i),
    .start_i             (tcm_ready_i),
    .boot_addr_i         (boot_addr_i),
    .hart_id_i           (hart_id_i),
    .fetch_instr_i       (fetch_id_instr),
    .fetch_issue_cnt_o   (id_fetch_issue_cnt),
    .fetch_redirect_o    (backend_fetch_redirect),
    .itcm_req_o          (itcm_data_req_o),
    .itcm_gnt_i          (itcm_data_gnt_i),
    .itcm_even_rdata_i   (itcm_even_rdata_i),
    .itcm_odd_rdata_i    (itcm_odd_rdata_i),
    .itcm_snoop_i        (itcm_snoop_i),
    .itcm_ecc_o          (itcm_data_ecc_o),
    .dtcm_req_o          (dtcm_data_req_o),
    .dtcm_gnt_i          (dtcm_data_gnt_i),
    .dtcm_rdata_i        (dtcm_rdata_i),
    .dtcm_snoop_i        (dtcm_snoop_i),
    .dtcm_ecc_o          (dtcm_data_ecc_o),
    .arb_slot_mode_o     (arb_slot_mode_o),
    .slot_count_i        (slot_count_i),
    .itcm_capture_i      (itcm_capture_i),
    .dtcm_capture_i      (dtcm_capture_i),
    .itcm_capture_clear_o(itcm_capture_clear_o),
    .dtcm_capture_clear_o(dtcm_capture_clear_o),
    .ecc_corrected_i     (ecc_corrected_i),
    .sleep_o             (sleep_o),
    .ecc_uncorrectable_o (ecc_uncorrectable_o),
    .commit_trace_o      (commit_trace_o),
    .btic_commit_o       (backend_fetch_btic_notice.commit),
    .btic_discard_o      (backend_fetch_btic_notice.discard),
    .btic_flush_o        (backend_fetch_btic_notice.flush),
    .btic_csr_index_o    (backend_fetch_btic_index),
    .btic_csr_we_o       (backend_fetch_btic_we),
    .btic_csr_wdata_o    (backend_fetch_btic_wdata),
    .btic_csr_rdata_i    (fetch_backend_btic_rdata),
    .slave_write_i       (itcm_slave_write_i)
  );

endmodule
