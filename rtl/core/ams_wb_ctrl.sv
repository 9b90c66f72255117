// WB control of the back end: commit and traps, the CSR file, debug,
// interrupt entry and register stacking. The instruction in WB commits,
// writes registers, accesses CSRs or traps, and an interrupt or debug halt is
// taken here as well. While the hart is halted the debug register port
// borrows the CSR port and register write port 0, which WB leaves unused
// because it is empty then. The stacking sequencer uses both write ports
// while WB is empty after a stacked take or holds a stacked mret.
module ams_wb_ctrl
  import ams_pkg::*;
  import ams_backend_pkg::*;
  import ams_fpu_pkg::*;
#(
    parameter  int unsigned BTIC_ENTRIES = ams_pkg::BTIC_ENTRIES_DEFAULT,
    localparam int unsigned BTIC_INDEX_W = $clog2(BTIC_ENTRIES)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            freeze_i,
    // Slot and peripheral freeze, without the frame check cycle
    input  logic                                            hart_freeze_i,
    input  logic                                            start_i,
    input  logic                                            run_i,
    input  logic             [            31:0]             boot_addr_i,
    input  logic             [            31:0]             hart_id_i,
    input  logic             [            31:0]             cycle_i,
    // Pipeline
    input  pipe_entry_t      [   NUM_PIPES-1:0]             wb_i,
    input  logic             [   NUM_PIPES-1:0]             wb_btic_hit_i,
    input  logic             [   NUM_PIPES-1:0][      31:0] wb_next_pc_i,
    input  logic                                            wb_itcm_store_i,
    input  logic                                            ex_redirect_i,
    input  logic                                            slave_refetch_i,
    input  logic                                            refetch_after_i,
    input  logic                                            periph_stall_i,
    input  logic             [            31:0]             mul_result_i,
    input  pipe_entry_t                                     div_entry_i,
    input  logic                                            div_done_i,
    input  logic             [            31:0]             div_result_i,
    input  logic             [            31:0]             fpu_result_i,
    input  fpu_flags_t                                      fpu_flags_i,
    input  fpu_flags_t                                      fpu_iter_flags_i,
    output logic             [       FRM_W-1:0]             frm_o,
    output fpu_flags_t                                      fflags_o,
    output logic                                            div_wait_o,
    output logic                                            div_flush_o,
    output logic                                            wfi_wait_o,
    output logic                                            redirect_o,
    output logic                                            redirect_irq_o,
    output logic             [            31:0]             redirect_target_o,
    output logic             [            31:0]             commit_pc_o,
    output logic             [   NUM_PIPES-1:0]             regfile_we_o,
    output logic             [   NUM_PIPES-1:0][REG_AW-1:0] regfile_waddr_o,
    output logic             [   NUM_PIPES-1:0][      31:0] regfile_wdata_o,
    output priv_e                                           data_priv_o,
    output priv_e                                           priv_o,
    output logic             [            15:0][       7:0] pmp_cfg_o,
    output logic             [            15:0][      31:0] pmp_addr_o,
    output commit_trace_t                                   commit_trace_o,
    output logic                                            ecc_uncorrectable_o,
    input  logic             [             1:0]             ecc_corrected_i,
    input  logic                                            slot_used_i,
    // TCM control and capture
    output logic                                            arb_slot_mode_o,
    input  logic             [             3:0]             slot_count_i,
    input  tcm_ecc_capture_t                                itcm_capture_i,
    input  tcm_ecc_capture_t                                dtcm_capture_i,
    output logic                                            itcm_capture_clear_o,
    output logic                                            dtcm_capture_clear_o,
    // BTIC
    output logic                                            btic_commit_o,
    output logic                                            btic_flush_o,
    output logic             [BTIC_INDEX_W-1:0]             btic_csr_index_o,
    output logic                                            btic_csr_we_o,
    output logic             [            31:0]             btic_csr_wdata_o,
    input  logic             [            31:0]             btic_csr_rdata_i,
    // Interrupt controller and vector read
    output logic                                            irq_csr_valid_o,
    output logic             [            11:0]             irq_csr_addr_o,
    output logic                                            irq_csr_write_o,
    output logic             [            31:0]             irq_csr_wdata_o,
    input  logic             [            31:0]             irq_csr_rdata_i,
    input  logic                                            irq_csr_hit_i,
    input  logic                                            irq_req_i,
    input  logic                                            irq_chain_i,
    input  logic             [            31:0]             irq_vector_i,
    input  logic                                            irq_wake_i,
    output logic                                            irq_take_o,
    output logic                                            irq_mret_o,
    output logic                                            irq_chain_take_o,
    output logic                                            irq_exception_o,
    output logic                                            slot_hold_o,
    output logic             [            31:0]             fetch_trap_vector_o,
    input  logic                                            vector_done_i,
    input  logic                                            vector_fault_i,
    input  logic                                            vector_ecc_i,
    input  logic             [            31:0]             vector_target_i,
    // Debug module, and the breakpoints and register reads in ID
    input  logic                                            dbg_halt_req_i,
    input  logic                                            dbg_resume_req_i,
    output logic                                            dbg_halted_o,
    output logic                                            dbg_havereset_o,
    input  logic                                            dbg_ackhavereset_i,
    input  logic                                            dbg_reg_req_i,
    input  logic                                            dbg_reg_we_i,
    input  logic             [            15:0]             dbg_reg_regno_i,
    input  logic             [            31:0]             dbg_reg_wdata_i,
    output logic             [            31:0]             dbg_reg_rdata_o,
    output logic                                            dbg_reg_done_o,
    output logic                                            dbg_reg_error_o,
    output logic                                            debug_enter_o,
    output logic                                            debug_issue_hold_o,
    output logic                                            debug_issue_single_o,
    input  logic                                            id_issue_i,
    input  logic             [ ISSUE_WIDTH-1:0][      31:0] id_pc_i,
    output logic             [ ISSUE_WIDTH-1:0]             bp_match_o,
    output logic             [ ISSUE_WIDTH-1:0]             bp_debug_o,
    output logic                                            debug_gpr_read_o,
    output logic             [      REG_AW-1:0]             debug_gpr_addr_o,
    input  logic             [            31:0]             debug_gpr_rdata_i,
    // Register stacking
    input  logic             [    NUM_REGS-1:1][      31:0] regs_i,
    input  logic             [             3:0]             irq_saved_level_i,
    output logic                                            irq_restore_o,
    output logic             [             3:0]             irq_restore_level_o,
    output logic             [             3:0]             irq_restore_saved_o,
    output tcm_req_t                                        stack_dtcm_req_o,
    input  logic             [  TCM_WORD_W-1:0]             dtcm_rdata_i,
    output tcm_ecc_report_t                                 stack_dtcm_ecc_o,
    output logic                                            frame_freeze_o,
    output logic                                            stack_issue_hold_o,
    output logic                                            stack_mem_hold_o,
    output logic                                            stack_wb_hold_o,
    output logic                                            redirect_fault_o
);

  logic                              stage_en;
  logic                              wb_redirect;
  logic                              wb_redirect_irq;
  logic           [      31:0]       wb_redirect_target;
  logic           [      31:0]       commit_pc_q;
  logic                              commit_pc_we;
  logic           [      31:0]       commit_pc;

  logic                              csr_valid;
  csr_op_e                           csr_op;
  logic           [      11:0]       csr_addr;
  logic           [      31:0]       csr_operand;
  logic                              csr_write;
  logic           [      31:0]       csr_rdata;
  logic                              csr_illegal;
  logic                              csr_refetch;
  logic                              csr_trap;
  logic           [       4:0]       csr_trap_cause;
  logic           [      31:0]       csr_trap_epc;
  logic           [      31:0]       csr_trap_tval;
  logic                              csr_mret;
  logic           [      31:0]       csr_mtvec;
  logic           [      31:0]       csr_mepc;
  priv_e                             csr_priv;
  logic           [       1:0]       retire_cnt;
  perf_events_t                      perf_events;
  perf_events_t                      csr_events;
  fpu_flags_t                        fflags_set;
  logic                              csr_trap_interrupt;
  logic                              wb_trap;
  logic           [       4:0]       wb_trap_cause;
  logic           [      31:0]       wb_trap_tval;
  logic                              wb_ecc_uncorrectable;
  logic                              csr_irq_enabled;
  logic                              csr_mret_irq_enabled;
  logic                              irq_slot_hold;
  logic                              vector_fault;
  logic                              irq_entry_busy;
  logic                              irq_vector_fault;

  // Register stacking
  logic                              stack_enable;
  logic                              stack_frame;
  logic                              stack_take;
  stack_before_t                     stack_before;
  logic           [      31:0]       csr_mscratch;
  logic                              csr_mstatus_mpie;
  priv_e                             csr_mstatus_mpp;
  logic                              stack_mret_start;
  logic                              stack_chain_ready;
  logic           [       1:0]       stack_we;
  logic           [       1:0][ 4:0] stack_waddr;
  logic           [       1:0][31:0] stack_wdata;
  logic                              stack_mscratch_we;
  logic           [      31:0]       stack_mscratch_wdata;
  logic                              stack_fail;
  logic                              stack_fail_pframe;
  logic                              stack_save;
  logic                              stack_entry_fault;
  logic           [      31:0]       stack_entry_fault_tval;
  logic                              stack_entry_fault_taken;
  logic                              stack_busy;
  logic                              stack_redirect;
  logic           [      31:0]       stack_target;
  logic                              stack_commit;
  frame_restore_t                    stack_restore;
  logic                              stack_read_fault;
  logic           [      31:0]       stack_read_fault_tval;
  logic                              stack_read_fault_ecc;
  logic                              stack_priv_valid;
  priv_e                             stack_priv;

  // CSR access of the instruction in WB, before the register port's
  logic                              wb_csr_valid;
  csr_op_e                           wb_csr_op;
  logic           [      11:0]       wb_csr_addr;
  logic           [      31:0]       wb_csr_operand;
  logic                              wb_csr_write;

  // Register writes of WB, before the register port's
  logic           [       1:0]       commit_we;
  logic           [       1:0][ 4:0] commit_waddr;
  logic           [       1:0][31:0] commit_wdata;

  // Debug
  logic                              debug_halt_pending;
  logic           [       2:0]       debug_halt_cause;
  logic                              debug_resume_ready;
  logic                              debug_enter;
  logic           [       2:0]       debug_cause;
  logic                              debug_resume;
  priv_e                             debug_resume_priv;
  logic           [      31:0]       debug_dpc;
  logic                              debug_ebreakm;
  logic                              debug_ebreaku;
  logic                              debug_irq_block;
  logic                              debug_csr_hit;
  logic           [      31:0]       debug_csr_rdata;
  logic                              debug_csr_we;
  logic           [      31:0]       debug_csr_wdata;
  logic                              debug_reg_csr_valid;
  logic           [      11:0]       debug_reg_csr_addr;
  logic                              debug_reg_csr_write;
  logic           [      31:0]       debug_reg_csr_wdata;
  logic                              debug_gpr_read;
  logic           [REG_AW-1:0]       debug_gpr_addr;
  logic                              debug_gpr_we;
  logic           [      31:0]       debug_gpr_wdata;

  // mstatus.MIE reaches the take decision through irq_enabled
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              csr_mstatus_mie;
  /* verilator lint_on UNUSEDSIGNAL */

  assign stage_en = !freeze_i;

  // Commit

  ams_wb_commit u_wb_commit (
      .hold_i                 (freeze_i),
      .cycle_i                (cycle_i),
      .wb_i                   (wb_i),
      .wb_btic_hit_i          (wb_btic_hit_i),
      .wb_next_pc_i           (wb_next_pc_i),
      .wb_itcm_store_i        (wb_itcm_store_i),
      .slave_refetch_i        (slave_refetch_i),
      .refetch_after_i        (refetch_after_i),
      .commit_pc_i            (commit_pc_q),
      .mul_result_i           (mul_result_i),
      .div_entry_i            (div_entry_i),
      .div_done_i             (div_done_i),
      .div_result_i           (div_result_i),
      .fpu_result_i           (fpu_result_i),
      .fpu_flags_i            (fpu_flags_i),
      .fpu_iter_flags_i       (fpu_iter_flags_i),
      .fflags_set_o           (fflags_set),
      .ecc_corrected_i        (ecc_corrected_i),
      .irq_req_i              (irq_req_i),
      .irq_chain_i            (irq_chain_i),
      .irq_vector_i           (irq_vector_i),
      .irq_wake_i             (irq_wake_i),
      .irq_csr_hit_i          (irq_csr_hit_i),
      .irq_enabled_i          (csr_irq_enabled),
      .mret_irq_enabled_i     (csr_mret_irq_enabled),
      .irq_take_o             (irq_take_o),
      .irq_chain_take_o       (irq_chain_take_o),
      .irq_exception_o        (irq_exception_o),
      .irq_slot_hold_o        (irq_slot_hold),
      .wfi_wait_o             (wfi_wait_o),
      .irq_entry_busy_i       (irq_entry_busy),
      .stack_enable_i         (stack_enable),
      .stack_frame_i          (stack_frame),
      .stack_busy_i           (stack_busy),
      .stack_redirect_i       (stack_redirect),
      .stack_target_i         (stack_target),
      .stack_commit_i         (stack_commit),
      .stack_read_fault_i     (stack_read_fault),
      .stack_read_fault_tval_i(stack_read_fault_tval),
      .stack_read_fault_ecc_i (stack_read_fault_ecc),
      .stack_entry_fault_i    (stack_entry_fault),
      .stack_mret_start_o     (stack_mret_start),
      .stack_mret_wait_o      (stack_wb_hold_o),
      .stack_chain_ready_o    (stack_chain_ready),
      .stack_entry_fault_o    (stack_entry_fault_taken),
      .debug_halt_pending_i   (debug_halt_pending),
      .debug_halt_cause_i     (debug_halt_cause),
      .debug_resume_ready_i   (debug_resume_ready),
      .debug_dpc_i            (debug_dpc),
      .debug_ebreakm_i        (debug_ebreakm),
      .debug_ebreaku_i        (debug_ebreaku),
      .debug_irq_block_i      (debug_irq_block),
      .debug_enter_o          (debug_enter),
      .debug_cause_o          (debug_cause),
      .debug_resume_o         (debug_resume),
      .csr_valid_o            (wb_csr_valid),
      .csr_op_o               (wb_csr_op),
      .csr_addr_o             (wb_csr_addr),
      .csr_operand_o          (wb_csr_operand),
      .csr_write_o            (wb_csr_write),
      .csr_rdata_i            (csr_rdata),
      .csr_illegal_i          (csr_illegal),
      .csr_refetch_i          (csr_refetch),
      .trap_o                 (wb_trap),
      .trap_interrupt_o       (csr_trap_interrupt),
      .trap_cause_o           (wb_trap_cause),
      .trap_epc_o             (csr_trap_epc),
      .trap_tval_o            (wb_trap_tval),
      .mret_o                 (csr_mret),
      .mtvec_i                (csr_mtvec),
      .mepc_i                 (csr_mepc),
      .priv_i                 (csr_priv),
      .retire_cnt_o           (retire_cnt),
      .events_o               (perf_events),
      .we_o                   (commit_we),
      .waddr_o                (commit_waddr),
      .wdata_o                (commit_wdata),
      .redirect_o             (wb_redirect),
      .redirect_irq_o         (wb_redirect_irq),
      .redirect_target_o      (wb_redirect_target),
      .commit_pc_we_o         (commit_pc_we),
      .commit_pc_o            (commit_pc),
      .btic_commit_o          (btic_commit_o),
      .btic_flush_o           (btic_flush_o),
      .div_wait_o             (div_wait_o),
      .div_flush_o            (div_flush_o),
      .ecc_uncorrectable_o    (wb_ecc_uncorrectable),
      .commit_trace_o         (commit_trace_o)
  );

  assign redirect_o        = wb_redirect;
  assign redirect_irq_o    = wb_redirect_irq;
  assign redirect_target_o = wb_redirect_target;
  assign commit_pc_o       = commit_pc;
  assign debug_enter_o     = debug_enter;

  // pc after the last commit, or the boot address before the first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pc_q <= '0;
    end else if (start_i && !run_i) begin
      commit_pc_q <= boot_addr_i;
    end else if (stage_en && vector_done_i) begin
      commit_pc_q <= vector_target_i;
    end else if (commit_pc_we) begin
      commit_pc_q <= commit_pc;
    end
  end

  // Interrupt entry

  ams_irq_entry u_irq_entry (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .freeze_i              (freeze_i),
      .redirect_i            (wb_redirect),
      .redirect_irq_i        (wb_redirect_irq),
      .redirect_target_i     (wb_redirect_target),
      .vector_done_i         (vector_done_i),
      .vector_fault_i        (vector_fault_i),
      .vector_ecc_i          (vector_ecc_i),
      .wb_trap_i             (wb_trap),
      .wb_trap_cause_i       (wb_trap_cause),
      .wb_trap_tval_i        (wb_trap_tval),
      .wb_ecc_uncorrectable_i(wb_ecc_uncorrectable),
      .slot_hold_i           (irq_slot_hold),
      .periph_stall_i        (periph_stall_i),
      .stack_save_i          (stack_save),
      .frame_fault_i         (stack_entry_fault_taken),
      .frame_fault_tval_i    (stack_entry_fault_tval),
      .csr_trap_o            (csr_trap),
      .csr_trap_cause_o      (csr_trap_cause),
      .csr_trap_tval_o       (csr_trap_tval),
      .csr_vector_fault_o    (vector_fault),
      .vector_fault_o        (irq_vector_fault),
      .ecc_uncorrectable_o   (ecc_uncorrectable_o),
      .slot_hold_o           (slot_hold_o),
      .entry_busy_o          (irq_entry_busy)
  );

  // A stacked mret puts the controller's levels back from its frame
  assign irq_mret_o          = stage_en && csr_mret && !stack_commit;
  assign irq_restore_o       = stage_en && csr_mret && stack_commit;
  assign irq_restore_level_o = stack_restore.status.level;
  assign irq_restore_saved_o = stack_restore.status.saved;
  assign fetch_trap_vector_o = csr_mtvec;

  // Debug

  ams_debug u_debug (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .en_i             (stage_en),
      .run_i            (run_i),
      .halt_req_i       (dbg_halt_req_i),
      .resume_req_i     (dbg_resume_req_i),
      .halted_o         (dbg_halted_o),
      .havereset_o      (dbg_havereset_o),
      .ackhavereset_i   (dbg_ackhavereset_i),
      .reg_req_i        (dbg_reg_req_i),
      .reg_we_i         (dbg_reg_we_i),
      .reg_regno_i      (dbg_reg_regno_i),
      .reg_wdata_i      (dbg_reg_wdata_i),
      .reg_rdata_o      (dbg_reg_rdata_o),
      .reg_done_o       (dbg_reg_done_o),
      .reg_error_o      (dbg_reg_error_o),
      .halt_pending_o   (debug_halt_pending),
      .halt_cause_o     (debug_halt_cause),
      .resume_ready_o   (debug_resume_ready),
      .enter_i          (debug_enter),
      .enter_cause_i    (debug_cause),
      .enter_pc_i       (commit_pc),
      .resume_i         (debug_resume),
      .priv_i           (csr_priv),
      .resume_priv_o    (debug_resume_priv),
      .dpc_o            (debug_dpc),
      .ebreakm_o        (debug_ebreakm),
      .ebreaku_o        (debug_ebreaku),
      .irq_block_o      (debug_irq_block),
      .issue_hold_o     (debug_issue_hold_o),
      .issue_single_o   (debug_issue_single_o),
      .issue_i          (id_issue_i),
      .issue_drop_i     (wb_redirect || ex_redirect_i),
      .refetch_i        (slave_refetch_i),
      .commit_i         (commit_pc_we),
      .csr_addr_i       (csr_addr),
      .csr_hit_o        (debug_csr_hit),
      .csr_rdata_o      (debug_csr_rdata),
      .csr_we_i         (debug_csr_we),
      .csr_wdata_i      (debug_csr_wdata),
      .reg_csr_valid_o  (debug_reg_csr_valid),
      .reg_csr_addr_o   (debug_reg_csr_addr),
      .reg_csr_write_o  (debug_reg_csr_write),
      .reg_csr_wdata_o  (debug_reg_csr_wdata),
      .reg_csr_rdata_i  (csr_rdata),
      .reg_csr_illegal_i(csr_illegal),
      .reg_gpr_read_o   (debug_gpr_read),
      .reg_gpr_addr_o   (debug_gpr_addr),
      .reg_gpr_rdata_i  (debug_gpr_rdata_i),
      .reg_gpr_we_o     (debug_gpr_we),
      .reg_gpr_wdata_o  (debug_gpr_wdata),
      .id_pc_i          (id_pc_i),
      .bp_match_o       (bp_match_o),
      .bp_debug_o       (bp_debug_o)
  );

  assign debug_gpr_read_o = debug_gpr_read;
  assign debug_gpr_addr_o = debug_gpr_addr;

  // The register port takes the CSR port and write port 0
  always_comb begin
    csr_valid   = wb_csr_valid;
    csr_op      = wb_csr_op;
    csr_addr    = wb_csr_addr;
    csr_operand = wb_csr_operand;
    csr_write   = wb_csr_write;
    if (debug_gpr_read) begin
      csr_valid   = debug_reg_csr_valid;
      csr_op      = debug_reg_csr_write ? CSR_OP_RW : CSR_OP_RS;
      csr_addr    = debug_reg_csr_addr;
      csr_operand = debug_reg_csr_write ? debug_reg_csr_wdata : 32'd0;
      csr_write   = debug_reg_csr_write;
    end
  end

  always_comb begin
    regfile_we_o    = commit_we;
    regfile_waddr_o = commit_waddr;
    regfile_wdata_o = commit_wdata;
    for (int unsigned port = 0; port < NUM_PIPES; port++) begin
      if (stack_we[port]) begin
        regfile_we_o[port]    = 1'b1;
        regfile_waddr_o[port] = stack_waddr[port];
        regfile_wdata_o[port] = stack_wdata[port];
      end
    end
    if (debug_gpr_we) begin
      regfile_we_o[0]    = 1'b1;
      regfile_waddr_o[0] = debug_gpr_addr;
      regfile_wdata_o[0] = debug_gpr_wdata;
    end
  end

  // CSR file

  ams_csr #(
      .BticEntries(BTIC_ENTRIES)
  ) u_csr (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .en_i                  (stage_en),
      .run_i                 (run_i),
      .hart_id_i             (hart_id_i),
      .csr_valid_i           (csr_valid),
      .csr_op_i              (csr_op),
      .csr_addr_i            (csr_addr),
      .csr_operand_i         (csr_operand),
      .csr_write_i           (csr_write),
      .csr_rdata_o           (csr_rdata),
      .csr_illegal_o         (csr_illegal),
      .csr_refetch_o         (csr_refetch),
      .trap_i                (csr_trap),
      .trap_interrupt_i      (csr_trap_interrupt),
      .trap_cause_i          (csr_trap_cause),
      .trap_epc_i            (csr_trap_epc),
      .trap_tval_i           (csr_trap_tval),
      .mret_i                (csr_mret),
      .chain_i               (irq_chain_take_o),
      .vector_fault_i        (vector_fault),
      .stack_mscratch_we_i   (stack_mscratch_we),
      .stack_mscratch_wdata_i(stack_mscratch_wdata),
      .stack_fail_i          (stack_fail),
      .stack_fail_pframe_i   (stack_fail_pframe),
      .stack_restore_i       (stack_commit),
      .stack_restore_value_i (stack_restore),
      .stack_enable_o        (stack_enable),
      .stack_frame_o         (stack_frame),
      .stack_take_o          (stack_take),
      .stack_before_o        (stack_before),
      .mscratch_o            (csr_mscratch),
      .mstatus_mpie_o        (csr_mstatus_mpie),
      .mstatus_mpp_o         (csr_mstatus_mpp),
      .debug_enter_i         (debug_enter),
      .debug_resume_i        (debug_resume),
      .debug_resume_priv_i   (debug_resume_priv),
      .debug_csr_hit_i       (debug_csr_hit),
      .debug_csr_rdata_i     (debug_csr_rdata),
      .debug_csr_we_o        (debug_csr_we),
      .debug_csr_wdata_o     (debug_csr_wdata),
      .mtvec_o               (csr_mtvec),
      .mepc_o                (csr_mepc),
      .priv_o                (csr_priv),
      .data_priv_o           (data_priv_o),
      .mstatus_mie_o         (csr_mstatus_mie),
      .irq_enabled_o         (csr_irq_enabled),
      .mret_irq_enabled_o    (csr_mret_irq_enabled),
      .pmp_cfg_o             (pmp_cfg_o),
      .pmp_addr_o            (pmp_addr_o),
      .retire_cnt_i          (retire_cnt),
      .events_i              (csr_events),
      .fflags_set_i          (fflags_set),
      .frm_o                 (frm_o),
      .fflags_o              (fflags_o),
      .arb_slot_mode_o       (arb_slot_mode_o),
      .slot_count_i          (slot_count_i),
      .itcm_capture_i        (itcm_capture_i),
      .dtcm_capture_i        (dtcm_capture_i),
      .itcm_capture_clear_o  (itcm_capture_clear_o),
      .dtcm_capture_clear_o  (dtcm_capture_clear_o),
      .btic_index_o          (btic_csr_index_o),
      .btic_tag_we_o         (btic_csr_we_o),
      .btic_tag_wdata_o      (btic_csr_wdata_o),
      .btic_tag_rdata_i      (btic_csr_rdata_i),
      .irq_csr_valid_o       (irq_csr_valid_o),
      .irq_csr_wdata_o       (irq_csr_wdata_o),
      .irq_csr_rdata_i       (irq_csr_rdata_i),
      .irq_csr_hit_i         (irq_csr_hit_i),
      .irq_pending_i         (irq_req_i)
  );

  // Slave slots come from the top level, and count in frozen cycles too
  always_comb begin
    csr_events           = perf_events;
    csr_events.slot_used = slot_used_i;
  end

  assign irq_csr_addr_o  = csr_addr;
  assign irq_csr_write_o = csr_write;
  // Fetch checks the return stream of a stacked mret with the frame's
  // privilege from the cycle its mepc arrives
  assign priv_o          = stack_priv_valid ? stack_priv : pmp_priv(csr_priv);

  // Register stacking

  ams_stack u_stack (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .freeze_i           (hart_freeze_i),
      .take_i             (stack_take),
      .before_i           (stack_before),
      .saved_level_i      (irq_saved_level_i),
      .vector_fault_i     (irq_vector_fault),
      .mstatus_mpie_i     (csr_mstatus_mpie),
      .mstatus_mpp_i      (csr_mstatus_mpp),
      .mepc_i             (csr_mepc),
      .mscratch_i         (csr_mscratch),
      .fcsr_i             ({frm_o, fflags_o}),
      .regs_i             (regs_i),
      .mret_start_i       (stack_mret_start),
      .chain_i            (stack_chain_ready),
      .pmp_cfg_i          (pmp_cfg_o),
      .pmp_addr_i         (pmp_addr_o),
      .dtcm_req_o         (stack_dtcm_req_o),
      .dtcm_rdata_i       (dtcm_rdata_i),
      .dtcm_ecc_o         (stack_dtcm_ecc_o),
      .regfile_we_o       (stack_we),
      .regfile_waddr_o    (stack_waddr),
      .regfile_wdata_o    (stack_wdata),
      .mscratch_we_o      (stack_mscratch_we),
      .mscratch_wdata_o   (stack_mscratch_wdata),
      .fail_o             (stack_fail),
      .fail_pframe_o      (stack_fail_pframe),
      .save_o             (stack_save),
      .mem_wait_o         (stack_mem_hold_o),
      .frame_freeze_o     (frame_freeze_o),
      .entry_fault_o      (stack_entry_fault),
      .entry_fault_tval_o (stack_entry_fault_tval),
      .restore_busy_o     (stack_busy),
      .return_redirect_o  (stack_redirect),
      .return_target_o    (stack_target),
      .commit_o           (stack_commit),
      .restore_o          (stack_restore),
      .read_fault_o       (stack_read_fault),
      .read_fault_tval_o  (stack_read_fault_tval),
      .read_fault_ecc_o   (stack_read_fault_ecc),
      .return_priv_valid_o(stack_priv_valid),
      .return_priv_o      (stack_priv)
  );

  assign stack_issue_hold_o = stack_busy;
  assign redirect_fault_o   = stack_entry_fault_taken;

endmodule
