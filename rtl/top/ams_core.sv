// The hart, made of the fetch unit, the back end and the interrupt controller.
// Fetch runs ahead of issue into its queue, and the back end applies the
// release rule, so the timing seen at commit follows the program alone.
// Interrupts and debug halts are taken at WB, and an interrupt enters through
// the vector table, which fetch reads in the cycles the release rule waits
// anyway. A peripheral access in WB freezes fetch and the back end alike
// until its response, and so does the frame check cycle of a stacked
// interrupt entry. The FPU is a unit of its own beside the back end, which
// feeds it from EX and takes its results in WB.
module ams_core #(
    parameter int unsigned BTIC_ENTRIES      = ams_pkg::BTIC_ENTRIES_DEFAULT,
    parameter int unsigned FETCH_QUEUE_DEPTH = ams_pkg::FETCH_QUEUE_DEPTH_DEFAULT,
    parameter int unsigned NUM_IRQ           = ams_pkg::NUM_IRQ_DEFAULT
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               tcm_ready_i,
    input logic               freeze_i,
    input logic [       31:0] boot_addr_i,
    input logic [       31:0] hart_id_i,
    // Interrupt lines, already synchronized in ams_top
    input logic [NUM_IRQ-1:0] irq_i,

    // ITCM
    output ams_pkg::itcm_fetch_req_t                           itcm_fetch_req_o,
    input  logic                                               itcm_fetch_gnt_i,
    output ams_pkg::tcm_req_t                                  itcm_data_req_o,
    input  logic                                               itcm_data_gnt_i,
    input  logic                     [ams_pkg::TCM_WORD_W-1:0] itcm_even_rdata_i,
    input  logic                     [ams_pkg::TCM_WORD_W-1:0] itcm_odd_rdata_i,
    input  ams_pkg::tcm_req_t                                  itcm_snoop_i,
    output ams_pkg::tcm_ecc_report_t                           itcm_fetch_even_ecc_o,
    output ams_pkg::tcm_ecc_report_t                           itcm_fetch_odd_ecc_o,
    output ams_pkg::tcm_ecc_report_t                           itcm_data_ecc_o,

    // DTCM
    output ams_pkg::tcm_req_t                                  dtcm_data_req_o,
    input  logic                                               dtcm_data_gnt_i,
    input  logic                     [ams_pkg::TCM_WORD_W-1:0] dtcm_rdata_i,
    input  ams_pkg::tcm_req_t                                  dtcm_snoop_i,
    output ams_pkg::tcm_ecc_report_t                           dtcm_data_ecc_o,

    // TCM control and status
    output logic                            arb_slot_mode_o,
    input  logic                      [3:0] slot_count_i,
    input  ams_pkg::tcm_ecc_capture_t       itcm_capture_i,
    input  ams_pkg::tcm_ecc_capture_t       dtcm_capture_i,
    output logic                            itcm_capture_clear_o,
    output logic                            dtcm_capture_clear_o,
    input  logic                      [1:0] ecc_corrected_i,
    input  logic                            slot_used_i,

    // Slave write into ITCM
    input logic itcm_slave_write_i,

    // Slots held off during an interrupt entry
    output logic slot_hold_o,

    // Debug
    input  logic        dbg_halt_req_i,
    input  logic        dbg_resume_req_i,
    output logic        dbg_halted_o,
    output logic        dbg_havereset_o,
    input  logic        dbg_ackhavereset_i,
    input  logic        dbg_reg_req_i,
    input  logic        dbg_reg_we_i,
    input  logic [15:0] dbg_reg_regno_i,
    input  logic [31:0] dbg_reg_wdata_i,
    output logic [31:0] dbg_reg_rdata_o,
    output logic        dbg_reg_done_o,
    output logic        dbg_reg_error_o,

    // Peripheral access to the master port
    output ams_master_pkg::periph_req_t periph_req_o,
    input  ams_master_pkg::periph_rsp_t periph_rsp_i,
    output logic                        periph_ack_o,

    // Status and trace
    output logic                   sleep_o,
    output logic                   ecc_uncorrectable_o,
    output ams_pkg::commit_trace_t commit_trace_o,

    // Register-file write ports
    output logic [1:0]                      regfile_we_o,
    output logic [1:0][ams_pkg::REG_AW-1:0] regfile_waddr_o,
    output logic [1:0][  ams_pkg::XLEN-1:0] regfile_wdata_o
);

  import ams_pkg::*;
  import ams_fetch_pkg::*;
  import ams_fpu_pkg::*;

  localparam int unsigned BTIC_INDEX_W = $clog2(BTIC_ENTRIES);

  // The whole hart holds in a slot cycle and while WB waits for the bus. The
  // back end adds the frame check cycle itself, and fetch and the FPU hold
  // in it too.
  logic backend_periph_stall;
  logic backend_frame_freeze;
  logic hart_freeze;

  assign hart_freeze = freeze_i || backend_periph_stall;

  fetch_instr_t    [             1:0] fetch_id_instr;
  logic            [             1:0] id_fetch_issue_cnt;
  fetch_redirect_t                    backend_fetch_redirect;
  btic_notice_t                       backend_fetch_btic_notice;
  logic            [BTIC_INDEX_W-1:0] backend_fetch_btic_index;
  logic                               backend_fetch_btic_we;
  logic            [            31:0] backend_fetch_btic_wdata;
  logic            [            31:0] fetch_backend_btic_rdata;

  // Execute check of fetch: both words of each packet in IF2, and of each
  // packet a BTIC hit supplied in the cycle after the lookup. The whole-packet
  // fault input of the hit check stays unused here.
  localparam int unsigned PMP_ENTRIES = 16;

  /* verilator lint_off UNUSEDSIGNAL */
  logic         [BTIC_PACKETS-1:0]       fetch_pmp_btic_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  packet_addr_t [BTIC_PACKETS-1:0]       fetch_pmp_btic_addr;
  logic         [BTIC_PACKETS-1:0][ 1:0] pmp_fetch_btic_fault;
  packet_addr_t [             1:0]       fetch_pmp_if2_addr;
  logic         [             1:0][ 1:0] pmp_fetch_if2_deny;
  priv_e                                 backend_pmp_priv;
  logic         [ PMP_ENTRIES-1:0][ 7:0] backend_pmp_cfg;
  logic         [ PMP_ENTRIES-1:0][31:0] backend_pmp_addr;

  for (genvar lane = 0; lane < 2; lane++) begin : gen_if2_pmp
    for (genvar word = 0; word < 2; word++) begin : gen_word
      logic allow;

      ams_pmp #(
          .ENTRIES(PMP_ENTRIES)
      ) u_pmp (
          .cfg_i        (backend_pmp_cfg),
          .addr_i       (backend_pmp_addr),
          .priv_i       (backend_pmp_priv),
          .check_addr_i ({fetch_pmp_if2_addr[lane], 1'(word), 2'b00}),
          .check_size_i (2'd2),
          .check_exec_i (1'b1),
          .check_read_i (1'b0),
          .check_write_i(1'b0),
          .allow_o      (allow)
      );

      assign pmp_fetch_if2_deny[lane][word] = !allow;
    end
  end

  for (genvar packet = 0; packet < BTIC_PACKETS; packet++) begin : gen_btic_pmp
    for (genvar word = 0; word < 2; word++) begin : gen_word
      logic allow;

      ams_pmp #(
          .ENTRIES(PMP_ENTRIES)
      ) u_pmp (
          .cfg_i        (backend_pmp_cfg),
          .addr_i       (backend_pmp_addr),
          .priv_i       (backend_pmp_priv),
          .check_addr_i ({fetch_pmp_btic_addr[packet], 1'(word), 2'b00}),
          .check_size_i (2'd2),
          .check_exec_i (1'b1),
          .check_read_i (1'b0),
          .check_write_i(1'b0),
          .allow_o      (allow)
      );

      assign pmp_fetch_btic_fault[packet][word] = !allow;
    end
  end

  // Interrupt controller and the vector read
  logic        backend_irq_csr_valid;
  logic [11:0] backend_irq_csr_addr;
  logic        backend_irq_csr_write;
  logic [31:0] backend_irq_csr_wdata;
  logic [31:0] irq_backend_csr_rdata;
  logic        irq_backend_csr_hit;
  logic        irq_backend_req;
  logic        irq_backend_chain;
  logic [31:0] irq_backend_vector;
  logic        irq_backend_wake;
  logic        backend_irq_take;
  logic        backend_irq_mret;
  logic        backend_irq_chain_take;
  logic        backend_irq_exception;
  logic        backend_fetch_vector;
  logic [31:0] backend_fetch_trap_vector;
  logic        fetch_backend_vector_done;
  logic        fetch_backend_vector_fault;
  logic        fetch_backend_vector_ecc;
  logic [31:0] fetch_backend_vector_target;

  // Request details the back end does not need: the vector carries the source
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ 5:0] irq_req_id;
  logic [ 3:0] irq_req_prio;
  logic [ 5:0] irq_chain_id;
  logic [31:0] irq_chain_vector;
  logic [ 3:0] irq_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ 3:0] irq_backend_saved_level;
  logic        backend_irq_restore;
  logic [ 3:0] backend_irq_restore_level;
  logic [ 3:0] backend_irq_restore_saved;

  ams_irq #(
      .NUM_IRQ(NUM_IRQ)
  ) u_irq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .irq_i          (irq_i),
      .csr_valid_i    (backend_irq_csr_valid),
      .csr_addr_i     (backend_irq_csr_addr),
      .csr_write_i    (backend_irq_csr_write),
      .csr_wdata_i    (backend_irq_csr_wdata),
      .csr_rdata_o    (irq_backend_csr_rdata),
      .csr_hit_o      (irq_backend_csr_hit),
      .req_o          (irq_backend_req),
      .req_id_o       (irq_req_id),
      .req_prio_o     (irq_req_prio),
      .take_i         (backend_irq_take),
      .mret_i         (backend_irq_mret),
      .exception_i    (backend_irq_exception),
      .chain_o        (irq_backend_chain),
      .chain_id_o     (irq_chain_id),
      .chain_take_i   (backend_irq_chain_take),
      .req_vector_o   (irq_backend_vector),
      .chain_vector_o (irq_chain_vector),
      .level_o        (irq_level),
      .saved_o        (irq_backend_saved_level),
      .restore_i      (backend_irq_restore),
      .restore_level_i(backend_irq_restore_level),
      .restore_saved_i(backend_irq_restore_saved),
      .wake_o         (irq_backend_wake)
  );

  ams_fetch #(
      .FETCH_QUEUE_DEPTH(FETCH_QUEUE_DEPTH),
      .BTIC_ENTRIES     (BTIC_ENTRIES)
  ) u_fetch (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .freeze_i               (hart_freeze || backend_frame_freeze),
      .redirect_i             (backend_fetch_redirect),
      .itcm_req_o             (itcm_fetch_req_o),
      .itcm_gnt_i             (itcm_fetch_gnt_i),
      .itcm_even_rdata_i      (itcm_even_rdata_i),
      .itcm_odd_rdata_i       (itcm_odd_rdata_i),
      .ecc_even_o             (itcm_fetch_even_ecc_o),
      .ecc_odd_o              (itcm_fetch_odd_ecc_o),
      .id_instr_o             (fetch_id_instr),
      .id_issue_cnt_i         (id_fetch_issue_cnt),
      .btic_notice_i          (backend_fetch_btic_notice),
      .slave_flush_i          (itcm_slave_write_i),
      .btic_csr_index_i       (backend_fetch_btic_index),
      .btic_csr_we_i          (backend_fetch_btic_we),
      .btic_csr_wdata_i       (backend_fetch_btic_wdata),
      .btic_csr_rdata_o       (fetch_backend_btic_rdata),
      .btic_check_valid_o     (fetch_pmp_btic_valid),
      .btic_check_addr_o      (fetch_pmp_btic_addr),
      .btic_check_fault_i     ('0),
      .btic_check_word_fault_i(pmp_fetch_btic_fault),
      .pmp_if2_addr_o         (fetch_pmp_if2_addr),
      .pmp_if2_deny_i         (pmp_fetch_if2_deny),
      .redirect_vector_i      (backend_fetch_vector),
      .trap_vector_i          (backend_fetch_trap_vector),
      .vector_done_o          (fetch_backend_vector_done),
      .vector_fault_o         (fetch_backend_vector_fault),
      .vector_ecc_o           (fetch_backend_vector_ecc),
      .vector_target_o        (fetch_backend_vector_target)
  );

  // FPU
  logic              backend_fpu_valid_ex;
  fpu_op_e           backend_fpu_op_ex;
  fpu_rm_e           backend_fpu_rm_ex;
  logic       [31:0] backend_fpu_a_ex;
  logic       [31:0] backend_fpu_b_ex;
  logic       [31:0] backend_fpu_c_ex;
  logic              fpu_backend_valid_wb;
  logic       [31:0] fpu_backend_result_wb;
  fpu_flags_t        fpu_backend_flags_wb;
  logic              backend_fpu_iter_start;
  logic              backend_fpu_iter_sqrt;
  fpu_rm_e           backend_fpu_iter_rm;
  logic       [31:0] backend_fpu_iter_a;
  logic       [31:0] backend_fpu_iter_b;
  logic              backend_fpu_iter_abort;
  logic              fpu_backend_iter_busy;
  logic              fpu_backend_iter_done;
  logic       [31:0] fpu_backend_iter_result;
  fpu_flags_t        fpu_backend_iter_flags;

  ams_fpu u_fpu (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .en_i         (!(hart_freeze || backend_frame_freeze)),
      .valid_ex_i   (backend_fpu_valid_ex),
      .op_ex_i      (backend_fpu_op_ex),
      .rm_ex_i      (backend_fpu_rm_ex),
      .a_ex_i       (backend_fpu_a_ex),
      .b_ex_i       (backend_fpu_b_ex),
      .c_ex_i       (backend_fpu_c_ex),
      .valid_wb_o   (fpu_backend_valid_wb),
      .result_wb_o  (fpu_backend_result_wb),
      .flags_wb_o   (fpu_backend_flags_wb),
      .iter_start_i (backend_fpu_iter_start),
      .iter_sqrt_i  (backend_fpu_iter_sqrt),
      .iter_rm_i    (backend_fpu_iter_rm),
      .iter_a_i     (backend_fpu_iter_a),
      .iter_b_i     (backend_fpu_iter_b),
      .iter_abort_i (backend_fpu_iter_abort),
      .iter_busy_o  (fpu_backend_iter_busy),
      .iter_done_o  (fpu_backend_iter_done),
      .iter_result_o(fpu_backend_iter_result),
      .iter_flags_o (fpu_backend_iter_flags)
  );

  ams_backend #(
      .BTIC_ENTRIES(BTIC_ENTRIES)
  ) u_backend (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .freeze_i            (hart_freeze),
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
      .slot_used_i         (slot_used_i),
      .sleep_o             (sleep_o),
      .ecc_uncorrectable_o (ecc_uncorrectable_o),
      .commit_trace_o      (commit_trace_o),
      .regfile_we_o        (regfile_we_o),
      .regfile_waddr_o     (regfile_waddr_o),
      .regfile_wdata_o     (regfile_wdata_o),
      .btic_commit_o       (backend_fetch_btic_notice.commit),
      .btic_discard_o      (backend_fetch_btic_notice.discard),
      .btic_flush_o        (backend_fetch_btic_notice.flush),
      .btic_csr_index_o    (backend_fetch_btic_index),
      .btic_csr_we_o       (backend_fetch_btic_we),
      .btic_csr_wdata_o    (backend_fetch_btic_wdata),
      .btic_csr_rdata_i    (fetch_backend_btic_rdata),
      .slave_write_i       (itcm_slave_write_i),
      .irq_csr_valid_o     (backend_irq_csr_valid),
      .irq_csr_addr_o      (backend_irq_csr_addr),
      .irq_csr_write_o     (backend_irq_csr_write),
      .irq_csr_wdata_o     (backend_irq_csr_wdata),
      .irq_csr_rdata_i     (irq_backend_csr_rdata),
      .irq_csr_hit_i       (irq_backend_csr_hit),
      .irq_req_i           (irq_backend_req),
      .irq_chain_i         (irq_backend_chain),
      .irq_vector_i        (irq_backend_vector),
      .irq_wake_i          (irq_backend_wake),
      .irq_take_o          (backend_irq_take),
      .irq_mret_o          (backend_irq_mret),
      .irq_chain_take_o    (backend_irq_chain_take),
      .irq_exception_o     (backend_irq_exception),
      .slot_hold_o         (slot_hold_o),
      .fetch_vector_o      (backend_fetch_vector),
      .fetch_trap_vector_o (backend_fetch_trap_vector),
      .vector_done_i       (fetch_backend_vector_done),
      .vector_fault_i      (fetch_backend_vector_fault),
      .vector_ecc_i        (fetch_backend_vector_ecc),
      .vector_target_i     (fetch_backend_vector_target),
      .dbg_halt_req_i      (dbg_halt_req_i),
      .dbg_resume_req_i    (dbg_resume_req_i),
      .dbg_halted_o        (dbg_halted_o),
      .dbg_havereset_o     (dbg_havereset_o),
      .dbg_ackhavereset_i  (dbg_ackhavereset_i),
      .dbg_reg_req_i       (dbg_reg_req_i),
      .dbg_reg_we_i        (dbg_reg_we_i),
      .dbg_reg_regno_i     (dbg_reg_regno_i),
      .dbg_reg_wdata_i     (dbg_reg_wdata_i),
      .dbg_reg_rdata_o     (dbg_reg_rdata_o),
      .dbg_reg_done_o      (dbg_reg_done_o),
      .dbg_reg_error_o     (dbg_reg_error_o),
      .priv_o              (backend_pmp_priv),
      .pmp_cfg_o           (backend_pmp_cfg),
      .pmp_addr_o          (backend_pmp_addr),
      .periph_req_o        (periph_req_o),
      .periph_rsp_i        (periph_rsp_i),
      .periph_ack_o        (periph_ack_o),
      .periph_stall_o      (backend_periph_stall),
      .fpu_valid_ex_o      (backend_fpu_valid_ex),
      .fpu_op_ex_o         (backend_fpu_op_ex),
      .fpu_rm_ex_o         (backend_fpu_rm_ex),
      .fpu_a_ex_o          (backend_fpu_a_ex),
      .fpu_b_ex_o          (backend_fpu_b_ex),
      .fpu_c_ex_o          (backend_fpu_c_ex),
      .fpu_valid_wb_i      (fpu_backend_valid_wb),
      .fpu_result_wb_i     (fpu_backend_result_wb),
      .fpu_flags_wb_i      (fpu_backend_flags_wb),
      .fpu_iter_start_o    (backend_fpu_iter_start),
      .fpu_iter_sqrt_o     (backend_fpu_iter_sqrt),
      .fpu_iter_rm_o       (backend_fpu_iter_rm),
      .fpu_iter_a_o        (backend_fpu_iter_a),
      .fpu_iter_b_o        (backend_fpu_iter_b),
      .fpu_iter_abort_o    (backend_fpu_iter_abort),
      .fpu_iter_busy_i     (fpu_backend_iter_busy),
      .fpu_iter_done_i     (fpu_backend_iter_done),
      .fpu_iter_result_i   (fpu_backend_iter_result),
      .fpu_iter_flags_i    (fpu_backend_iter_flags),
      .irq_saved_level_i   (irq_backend_saved_level),
      .irq_restore_o       (backend_irq_restore),
      .irq_restore_level_o (backend_irq_restore_level),
      .irq_restore_saved_o (backend_irq_restore_saved),
      .frame_freeze_o      (backend_frame_freeze)
  );

endmodule
