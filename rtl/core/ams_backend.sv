// Back end of the hart: ID, EX, MEM and WB for two pipes. ID issues up to
// two instructions in program order, branches and jumps to pipe 0 and memory
// ops to pipe 1, and WB commits, takes traps, interrupts and debug halts and
// redirects fetch. This module holds the redirect, issue and the register
// file, and the stages sit in their own modules. The FPU sits beside the back
// end in the hart, and its ports here follow the multiplier's and the
// divider's timing. The stacking sequencer in WB shares the DTCM port with
// the load-store unit and freezes the hart in the frame check cycle.
module ams_backend
  import ams_pkg::*;
  import ams_backend_pkg::*;
  import ams_master_pkg::*;
  import ams_fpu_pkg::*;
#(
    parameter  int unsigned BTIC_ENTRIES = ams_pkg::BTIC_ENTRIES_DEFAULT,
    localparam int unsigned BTIC_INDEX_W = $clog2(BTIC_ENTRIES)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Every state holds in a slot cycle or peripheral wait
    input  logic                                      freeze_i,
    input  logic                                      start_i,
    input  logic             [            31:0]       boot_addr_i,
    input  logic             [            31:0]       hart_id_i,
    input  fetch_instr_t     [             1:0]       fetch_instr_i,
    output logic             [             1:0]       fetch_issue_cnt_o,
    output fetch_redirect_t                           fetch_redirect_o,
    output tcm_req_t                                  itcm_req_o,
    input  logic                                      itcm_gnt_i,
    input  logic             [            71:0]       itcm_even_rdata_i,
    input  logic             [            71:0]       itcm_odd_rdata_i,
    input  tcm_req_t                                  itcm_snoop_i,
    output tcm_ecc_report_t                           itcm_ecc_o,
    output tcm_req_t                                  dtcm_req_o,
    input  logic                                      dtcm_gnt_i,
    input  logic             [            71:0]       dtcm_rdata_i,
    input  tcm_req_t                                  dtcm_snoop_i,
    output tcm_ecc_report_t                           dtcm_ecc_o,
    output logic                                      arb_slot_mode_o,
    input  logic             [             3:0]       slot_count_i,
    input  tcm_ecc_capture_t                          itcm_capture_i,
    input  tcm_ecc_capture_t                          dtcm_capture_i,
    output logic                                      itcm_capture_clear_o,
    output logic                                      dtcm_capture_clear_o,
    input  logic             [             1:0]       ecc_corrected_i,
    input  logic                                      slot_used_i = 1'b0,
    output logic                                      sleep_o,
    output logic                                      ecc_uncorrectable_o,
    output commit_trace_t                             commit_trace_o,
    // Register-file write ports, for the lockstep compare
    output logic             [             1:0]       regfile_we_o,
    output logic             [             1:0][ 4:0] regfile_waddr_o,
    output logic             [             1:0][31:0] regfile_wdata_o,
    // BTIC notices, CSRs and the slave write hook
    output logic                                      btic_commit_o,
    output logic                                      btic_discard_o,
    output logic                                      btic_flush_o,
    output logic             [BTIC_INDEX_W-1:0]       btic_csr_index_o,
    output logic                                      btic_csr_we_o,
    output logic             [            31:0]       btic_csr_wdata_o,
    input  logic             [            31:0]       btic_csr_rdata_i,
    input  logic                                      slave_write_i,
    // Interrupt controller
    output logic                                      irq_csr_valid_o,
    output logic             [            11:0]       irq_csr_addr_o,
    output logic                                      irq_csr_write_o,
    output logic             [            31:0]       irq_csr_wdata_o,
    input  logic             [            31:0]       irq_csr_rdata_i = '0,
    input  logic                                      irq_csr_hit_i = 1'b0,
    input  logic                                      irq_req_i = 1'b0,
    input  logic                                      irq_chain_i = 1'b0,
    input  logic             [            31:0]       irq_vector_i = '0,
    input  logic                                      irq_wake_i = 1'b0,
    output logic                                      irq_take_o,
    output logic                                      irq_mret_o,
    output logic                                      irq_chain_take_o,
    output logic                                      irq_exception_o,
    output logic                                      slot_hold_o,
    // Vector read. The redirect names a vector table entry, and fetch returns
    // the handler address it read, or mtvec when the entry is bad.
    output logic                                      fetch_vector_o,
    output logic             [            31:0]       fetch_trap_vector_o,
    input  logic                                      vector_done_i = 1'b0,
    input  logic                                      vector_fault_i = 1'b0,
    input  logic                                      vector_ecc_i = 1'b0,
    input  logic             [            31:0]       vector_target_i = '0,
    // Debug
    input  logic                                      dbg_halt_req_i = 1'b0,
    input  logic                                      dbg_resume_req_i = 1'b0,
    output logic                                      dbg_halted_o,
    output logic                                      dbg_havereset_o,
    input  logic                                      dbg_ackhavereset_i = 1'b0,
    input  logic                                      dbg_reg_req_i = 1'b0,
    input  logic                                      dbg_reg_we_i = 1'b0,
    input  logic             [            15:0]       dbg_reg_regno_i = '0,
    input  logic             [            31:0]       dbg_reg_wdata_i = '0,
    output logic             [            31:0]       dbg_reg_rdata_o,
    output logic                                      dbg_reg_done_o,
    output logic                                      dbg_reg_error_o,
    // Privilege and PMP settings for the execute check in fetch
    output priv_e                                     priv_o,
    output logic             [            15:0][ 7:0] pmp_cfg_o,
    output logic             [            15:0][31:0] pmp_addr_o,
    // Peripheral access, held in WB until the hart takes its response
    output periph_req_t                               periph_req_o,
    input  periph_rsp_t                               periph_rsp_i = '0,
    output logic                                      periph_ack_o,
    output logic                                      periph_stall_o,
    // FPU: pipelined ops from EX to WB, fdiv.s and fsqrt.s like the divider
    output logic                                      fpu_valid_ex_o,
    output fpu_op_e                                   fpu_op_ex_o,
    output fpu_rm_e                                   fpu_rm_ex_o,
    output logic             [            31:0]       fpu_a_ex_o,
    output logic             [            31:0]       fpu_b_ex_o,
    output logic             [            31:0]       fpu_c_ex_o,
    // Read by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                      fpu_valid_wb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [            31:0]       fpu_result_wb_i,
    input  fpu_flags_t                                fpu_flags_wb_i,
    output logic                                      fpu_iter_start_o,
    output logic                                      fpu_iter_sqrt_o,
    output fpu_rm_e                                   fpu_iter_rm_o,
    output logic             [            31:0]       fpu_iter_a_o,
    output logic             [            31:0]       fpu_iter_b_o,
    output logic                                      fpu_iter_abort_o,
    // Read by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                      fpu_iter_busy_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      fpu_iter_done_i,
    input  logic             [            31:0]       fpu_iter_result_i,
    input  fpu_flags_t                                fpu_iter_flags_i,
    // Register stacking: the controller's levels and the frame check cycle
    input  logic             [             3:0]       irq_saved_level_i = '0,
    output logic                                      irq_restore_o,
    output logic             [             3:0]       irq_restore_level_o,
    output logic             [             3:0]       irq_restore_saved_o,
    output logic                                      frame_freeze_o
);


  localparam int unsigned NUM_READ = 2 * ISSUE_WIDTH + 1;

  // Start, redirect and cycle count

  logic                   running_q;
  logic            [31:0] cycle_q;
  fetch_redirect_t        redirect_q;
  fetch_redirect_t        redirect_d;
  logic                   stage_en;

  logic                   ex_redirect;
  logic            [31:0] ex_redirect_target;
  logic                   wb_redirect;
  logic                   wb_redirect_irq;
  logic            [31:0] wb_redirect_target;
  logic                   redirect_vector_q;
  logic                   redirect_vector_d;
  logic                   slave_pending_q;
  logic                   slave_refetch;
  logic                   slave_refetch_late;
  logic                   periph_live;
  logic            [31:0] commit_pc;
  logic                   stage_freeze;
  logic                   frame_freeze;
  logic                   wb_redirect_fault;
  logic                   stack_issue_hold;
  logic                   stack_wb_hold;
  logic                   stack_mem_hold;

  // The frame check cycle of a stacked take freezes the hart like a slot,
  // but not the sequencer, which writes the last doubleword in it
  assign stage_freeze   = freeze_i || frame_freeze;
  assign frame_freeze_o = frame_freeze;
  assign stage_en       = !stage_freeze;

  // The boot redirect is not held by a freeze, so cycle 0 never slips
  always_comb begin
    redirect_d = redirect_q;
    redirect_vector_d = redirect_vector_q;
    if (start_i && !running_q) begin
      redirect_d = '{valid: 1'b1, target: boot_addr_i};
      redirect_vector_d = 1'b0;
    end else if (stage_en) begin
      redirect_vector_d = wb_redirect && wb_redirect_irq;
      // An interrupt taken in the refetch cycle of a slave write goes out
      // behind the refetch redirect, so the entry keeps its timing
      if (wb_redirect && (!slave_refetch || wb_redirect_irq || wb_redirect_fault)) begin
        redirect_d = '{valid: 1'b1, target: wb_redirect_target};
      end else if (ex_redirect) begin
        redirect_d = '{valid: 1'b1, target: ex_redirect_target};
      end else begin
        redirect_d.valid = 1'b0;
      end
    end
    // A slave write into ITCM refetches from the next commit point. Its
    // redirect goes out at once, from a frozen slot cycle too, so that the
    // refetch is anchored at the write.
    if (running_q && slave_write_i && !periph_live &&
        !(stage_en && wb_redirect && !slave_refetch)) begin
      redirect_d = '{valid: 1'b1, target: commit_pc};
      redirect_vector_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redirect_q        <= '0;
      redirect_vector_q <= 1'b0;
      running_q         <= 1'b0;
    end else begin
      redirect_q        <= redirect_d;
      redirect_vector_q <= redirect_vector_d;
      if (start_i) begin
        running_q <= 1'b1;
      end
    end
  end

  // Behind a slave write into ITCM, usually in a frozen slot cycle, WB, MEM
  // and EX are flushed without a commit in the first unfrozen cycle. That
  // cycle already counts for the release, so the count starts at 2 there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slave_pending_q <= 1'b0;
    end else if (slave_write_i && running_q) begin
      slave_pending_q <= 1'b1;
    end else if (stage_en) begin
      slave_pending_q <= 1'b0;
    end
  end

  // A peripheral access in WB may already be on the bus, so it must commit.
  // The refetch then waits for it and leaves from its response cycle as a WB
  // redirect to the pc after it.
  assign slave_refetch      = slave_pending_q && stage_en && !periph_live;
  assign slave_refetch_late = slave_pending_q && stage_en && periph_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else if (running_q) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign fetch_redirect_o = redirect_q;
  assign fetch_vector_o   = redirect_vector_q;

  // Every redirect drops the fills that are not released. A transfer that
  // missed reaches WB before its target can issue, so none is older than an
  // EX redirect and still in flight.
  assign btic_discard_o   = stage_en && (wb_redirect || ex_redirect);

  // ID and issue

  decoded_t   [ISSUE_WIDTH-1:0]             id_decoded;
  ex_entry_t  [ISSUE_WIDTH-1:0]             id_slot;
  logic       [ISSUE_WIDTH-1:0][      31:0] id_pc;
  logic       [ISSUE_WIDTH-1:0]             id_btic_hit;
  logic       [   NUM_READ-1:0][REG_AW-1:0] regfile_raddr;
  logic       [   NUM_READ-1:0][      31:0] regfile_rdata;
  logic       [  NUM_PIPES-1:0]             regfile_we;
  logic       [  NUM_PIPES-1:0][REG_AW-1:0] regfile_waddr;
  logic       [  NUM_PIPES-1:0][      31:0] regfile_wdata;
  logic       [ISSUE_WIDTH-1:0]             id_issue;
  logic                                     slot_a_pipe1;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     issue_frozen;
  logic                                     issue_released;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     div_busy;
  logic                                     wfi_busy;
  logic                                     wfi_wait;
  logic                                     ex_itcm_load;
  logic                                     ex_itcm_store;
  logic       [ISSUE_WIDTH-1:0]             bp_match;
  logic       [ISSUE_WIDTH-1:0]             bp_debug;
  logic                                     debug_gpr_read;
  logic       [     REG_AW-1:0]             debug_gpr_addr;
  logic                                     debug_issue_hold;
  logic                                     debug_issue_single;
  logic       [           31:0]             id_rs3_value;
  logic       [ISSUE_WIDTH-1:0]             id_dynamic_rm;
  logic                                     frm_write_busy;
  logic       [      FRM_W-1:0]             csr_frm;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  fpu_flags_t                               csr_fflags;
  /* verilator lint_on UNUSEDSIGNAL */

  ams_id_stage u_id_stage (
      .fetch_instr_i   (fetch_instr_i),
      .issue_i         (id_issue),
      .bp_match_i      (bp_match),
      .bp_debug_i      (bp_debug),
      .debug_gpr_read_i(debug_gpr_read),
      .debug_gpr_addr_i(debug_gpr_addr),
      .frm_i           (csr_frm),
      .regfile_raddr_o (regfile_raddr),
      .regfile_rdata_i (regfile_rdata),
      .decoded_o       (id_decoded),
      .slot_o          (id_slot),
      .rs3_value_o     (id_rs3_value),
      .dynamic_rm_o    (id_dynamic_rm),
      .pc_o            (id_pc),
      .btic_hit_o      (id_btic_hit)
  );

  ams_issue u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .hold_i           (stage_freeze),
      .run_i            (running_q),
      .fetch_instr_i    (fetch_instr_i),
      .decoded_i        (id_decoded),
      .redirect_valid_i (redirect_q.valid),
      .div_busy_i       (div_busy || wfi_busy || stack_issue_hold),
      .ex_itcm_load_i   (ex_itcm_load),
      .ex_itcm_store_i  (ex_itcm_store),
      .ex_redirect_i    (ex_redirect),
      .wb_redirect_i    (wb_redirect),
      .wb_anchor_early_i(slave_refetch && !wb_redirect_fault),
      .irq_entry_i      (wb_redirect_irq),
      .debug_hold_i     (debug_issue_hold),
      .single_i         (debug_issue_single),
      .dynamic_rm_i     (id_dynamic_rm),
      .frm_write_busy_i (frm_write_busy),
      .mem_hold_i       (stack_mem_hold),
      .issue_o          (id_issue),
      .slot_a_pipe1_o   (slot_a_pipe1),
      .frozen_o         (issue_frozen),
      .released_o       (issue_released)
  );

  assign fetch_issue_cnt_o = 2'(id_issue[0]) + 2'(id_issue[1]);

  assign regfile_we_o    = regfile_we;
  assign regfile_waddr_o = regfile_waddr;
  assign regfile_wdata_o = regfile_wdata;

  logic [NUM_REGS-1:1][31:0] regfile_regs;

  ams_regfile #(
      .NUM_READ(NUM_READ)
  ) u_regfile (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .raddr_i(regfile_raddr),
      .rdata_o(regfile_rdata),
      .we_i   (regfile_we),
      .waddr_i(regfile_waddr),
      .wdata_i(regfile_wdata),
      .regs_o (regfile_regs)
  );

  // EX

  ex_entry_t       [NUM_PIPES-1:0]       ex_entry;
  pipe_entry_t     [NUM_PIPES-1:0]       mem_entry;
  logic            [NUM_PIPES-1:0]       mem_btic_hit;
  logic            [NUM_PIPES-1:0][31:0] mem_next_pc;
  logic                                  mem_itcm_store;
  logic            [         31:0]       mem_load_data;
  logic                                  mem_ecc_fault;
  logic                                  mem_pmp_fault;
  pipe_entry_t     [NUM_PIPES-1:0]       wb_entry;
  pipe_entry_t     [NUM_PIPES-1:0]       wb_view;
  priv_e                                 csr_data_priv;
  logic            [         15:0][ 7:0] csr_pmp_cfg;
  logic            [         15:0][31:0] csr_pmp_addr;
  logic            [         31:0]       mul_result_wb;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  div_busy_unit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  div_abort;
  logic                                  div_done_unit;
  logic            [         31:0]       div_result_unit;
  logic                                  div_done;
  logic            [         31:0]       div_result;

  tcm_req_t                              lsu_dtcm_req;
  tcm_ecc_report_t                       lsu_dtcm_ecc;
  tcm_req_t                              stack_dtcm_req;
  tcm_ecc_report_t                       stack_dtcm_ecc;

  ams_ex_stage u_ex_stage (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .freeze_i            (stage_freeze),
      .id_slot_i           (id_slot),
      .id_btic_hit_i       (id_btic_hit),
      .id_rs3_value_i      (id_rs3_value),
      .id_slot_a_pipe1_i   (slot_a_pipe1),
      .wb_redirect_i       (wb_redirect),
      .wb_view_i           (wb_view),
      .regfile_we_i        (regfile_we),
      .regfile_waddr_i     (regfile_waddr),
      .regfile_wdata_i     (regfile_wdata),
      .data_priv_i         (csr_data_priv),
      .pmp_cfg_i           (csr_pmp_cfg),
      .pmp_addr_i          (csr_pmp_addr),
      .div_abort_i         (div_abort),
      .frm_i               (csr_frm),
      .ex_o                (ex_entry),
      .ex_redirect_o       (ex_redirect),
      .ex_redirect_target_o(ex_redirect_target),
      .ex_itcm_load_o      (ex_itcm_load),
      .ex_itcm_store_o     (ex_itcm_store),
      .mem_o               (mem_entry),
      .mem_btic_hit_o      (mem_btic_hit),
      .mem_next_pc_o       (mem_next_pc),
      .mem_itcm_store_o    (mem_itcm_store),
      .mem_load_data_o     (mem_load_data),
      .mem_ecc_fault_o     (mem_ecc_fault),
      .mem_pmp_fault_o     (mem_pmp_fault),
      .mul_result_o        (mul_result_wb),
      .div_busy_o          (div_busy_unit),
      .div_done_o          (div_done_unit),
      .div_result_o        (div_result_unit),
      .fpu_valid_ex_o      (fpu_valid_ex_o),
      .fpu_op_ex_o         (fpu_op_ex_o),
      .fpu_rm_ex_o         (fpu_rm_ex_o),
      .fpu_a_ex_o          (fpu_a_ex_o),
      .fpu_b_ex_o          (fpu_b_ex_o),
      .fpu_c_ex_o          (fpu_c_ex_o),
      .fpu_iter_start_o    (fpu_iter_start_o),
      .fpu_iter_sqrt_o     (fpu_iter_sqrt_o),
      .itcm_req_o          (itcm_req_o),
      .itcm_gnt_i          (itcm_gnt_i),
      .itcm_even_rdata_i   (itcm_even_rdata_i),
      .itcm_odd_rdata_i    (itcm_odd_rdata_i),
      .itcm_snoop_i        (itcm_snoop_i),
      .itcm_ecc_o          (itcm_ecc_o),
      .dtcm_req_o          (lsu_dtcm_req),
      .dtcm_gnt_i          (dtcm_gnt_i),
      .dtcm_rdata_i        (dtcm_rdata_i),
      .dtcm_snoop_i        (dtcm_snoop_i),
      .dtcm_ecc_o          (lsu_dtcm_ecc)
  );

  // The sequencer's accesses fall in cycles without a load or store in EX
  // or MEM, so the two never meet on the DTCM port
  assign dtcm_req_o = stack_dtcm_req.req ? stack_dtcm_req : lsu_dtcm_req;
  assign dtcm_ecc_o = stack_dtcm_ecc.valid ? stack_dtcm_ecc : lsu_dtcm_ecc;

  // MEM and WB

  logic [NUM_PIPES-1:0]       wb_btic_hit;
  logic [NUM_PIPES-1:0][31:0] wb_next_pc;
  logic                       wb_itcm_store;

  ams_mem_wb u_mem_wb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .freeze_i        (stage_freeze),
      .mem_i           (mem_entry),
      .mem_btic_hit_i  (mem_btic_hit),
      .mem_next_pc_i   (mem_next_pc),
      .mem_itcm_store_i(mem_itcm_store),
      .mem_load_data_i (mem_load_data),
      .mem_ecc_fault_i (mem_ecc_fault),
      .mem_pmp_fault_i (mem_pmp_fault),
      .wb_redirect_i   (wb_redirect),
      .wb_hold_i       (wfi_wait || stack_wb_hold),
      .wb_o            (wb_entry),
      .wb_view_o       (wb_view),
      .wb_btic_hit_o   (wb_btic_hit),
      .wb_next_pc_o    (wb_next_pc),
      .wb_itcm_store_o (wb_itcm_store),
      .periph_live_o   (periph_live),
      .periph_req_o    (periph_req_o),
      .periph_rsp_i    (periph_rsp_i),
      .periph_ack_o    (periph_ack_o),
      .periph_stall_o  (periph_stall_o)
  );

  logic        div_wait;
  logic        div_flush;
  logic        mem_div;
  pipe_entry_t div_entry_q;
  logic        debug_enter;

  ams_wb_ctrl #(
      .BTIC_ENTRIES(BTIC_ENTRIES)
  ) u_wb_ctrl (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .freeze_i            (stage_freeze),
      .hart_freeze_i       (freeze_i),
      .start_i             (start_i),
      .run_i               (running_q),
      // Bit 0 of an odd boot address goes with the boot redirect alone, so
      // a halt before the first instruction sees an even pc
      .boot_addr_i         ({boot_addr_i[31:1], 1'b0}),
      .hart_id_i           (hart_id_i),
      .cycle_i             (cycle_q),
      .wb_i                (wb_view),
      .wb_btic_hit_i       (wb_btic_hit),
      .wb_next_pc_i        (wb_next_pc),
      .wb_itcm_store_i     (wb_itcm_store),
      .ex_redirect_i       (ex_redirect),
      .slave_refetch_i     (slave_refetch),
      .refetch_after_i     (slave_refetch_late),
      .periph_stall_i      (periph_stall_o),
      .mul_result_i        (mul_result_wb),
      .div_entry_i         (div_entry_q),
      .div_done_i          (div_done),
      .div_result_i        (div_result),
      .fpu_result_i        (fpu_result_wb_i),
      .fpu_flags_i         (fpu_flags_wb_i),
      .fpu_iter_flags_i    (fpu_iter_flags_i),
      .frm_o               (csr_frm),
      .fflags_o            (csr_fflags),
      .div_wait_o          (div_wait),
      .div_flush_o         (div_flush),
      .wfi_wait_o          (wfi_wait),
      .redirect_o          (wb_redirect),
      .redirect_irq_o      (wb_redirect_irq),
      .redirect_target_o   (wb_redirect_target),
      .commit_pc_o         (commit_pc),
      .regfile_we_o        (regfile_we),
      .regfile_waddr_o     (regfile_waddr),
      .regfile_wdata_o     (regfile_wdata),
      .data_priv_o         (csr_data_priv),
      .priv_o              (priv_o),
      .pmp_cfg_o           (csr_pmp_cfg),
      .pmp_addr_o          (csr_pmp_addr),
      .commit_trace_o      (commit_trace_o),
      .ecc_uncorrectable_o (ecc_uncorrectable_o),
      .ecc_corrected_i     (ecc_corrected_i),
      .slot_used_i         (slot_used_i),
      .arb_slot_mode_o     (arb_slot_mode_o),
      .slot_count_i        (slot_count_i),
      .itcm_capture_i      (itcm_capture_i),
      .dtcm_capture_i      (dtcm_capture_i),
      .itcm_capture_clear_o(itcm_capture_clear_o),
      .dtcm_capture_clear_o(dtcm_capture_clear_o),
      .btic_commit_o       (btic_commit_o),
      .btic_flush_o        (btic_flush_o),
      .btic_csr_index_o    (btic_csr_index_o),
      .btic_csr_we_o       (btic_csr_we_o),
      .btic_csr_wdata_o    (btic_csr_wdata_o),
      .btic_csr_rdata_i    (btic_csr_rdata_i),
      .irq_csr_valid_o     (irq_csr_valid_o),
      .irq_csr_addr_o      (irq_csr_addr_o),
      .irq_csr_write_o     (irq_csr_write_o),
      .irq_csr_wdata_o     (irq_csr_wdata_o),
      .irq_csr_rdata_i     (irq_csr_rdata_i),
      .irq_csr_hit_i       (irq_csr_hit_i),
      .irq_req_i           (irq_req_i),
      .irq_chain_i         (irq_chain_i),
      .irq_vector_i        (irq_vector_i),
      .irq_wake_i          (irq_wake_i),
      .irq_take_o          (irq_take_o),
      .irq_mret_o          (irq_mret_o),
      .irq_chain_take_o    (irq_chain_take_o),
      .irq_exception_o     (irq_exception_o),
      .slot_hold_o         (slot_hold_o),
      .fetch_trap_vector_o (fetch_trap_vector_o),
      .vector_done_i       (vector_done_i),
      .vector_fault_i      (vector_fault_i),
      .vector_ecc_i        (vector_ecc_i),
      .vector_target_i     (vector_target_i),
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
      .debug_enter_o       (debug_enter),
      .debug_issue_hold_o  (debug_issue_hold),
      .debug_issue_single_o(debug_issue_single),
      .id_issue_i          (id_issue[0]),
      .id_pc_i             (id_pc),
      .bp_match_o          (bp_match),
      .bp_debug_o          (bp_debug),
      .debug_gpr_read_o    (debug_gpr_read),
      .debug_gpr_addr_o    (debug_gpr_addr),
      .debug_gpr_rdata_i   (regfile_rdata[0]),
      .regs_i              (regfile_regs),
      .irq_saved_level_i   (irq_saved_level_i),
      .irq_restore_o       (irq_restore_o),
      .irq_restore_level_o (irq_restore_level_o),
      .irq_restore_saved_o (irq_restore_saved_o),
      .stack_dtcm_req_o    (stack_dtcm_req),
      .dtcm_rdata_i        (dtcm_rdata_i),
      .stack_dtcm_ecc_o    (stack_dtcm_ecc),
      .frame_freeze_o      (frame_freeze),
      .stack_issue_hold_o  (stack_issue_hold),
      .stack_mem_hold_o    (stack_mem_hold),
      .stack_wb_hold_o     (stack_wb_hold),
      .redirect_fault_o    (wb_redirect_fault)
  );

  assign pmp_cfg_o  = csr_pmp_cfg;
  assign pmp_addr_o = csr_pmp_addr;
  assign sleep_o    = wfi_wait;

  // Divide waiting for its result after WB
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_entry_q <= '0;
    end else if (stage_en) begin
      if (slave_refetch || irq_take_o || debug_enter) begin
        div_entry_q.valid <= 1'b0;
      end else if (div_wait) begin
        div_entry_q <= (wb_entry[1].valid && is_iterative(wb_entry[1].dec.cls)) ? wb_entry[1] :
            wb_entry[0];
      end else if (div_done) begin
        div_entry_q.valid <= 1'b0;
      end
    end
  end

  // A WB redirect drops a divide still in MEM, or one in WB behind the trap.
  // fdiv.s and fsqrt.s share the waiting register and every rule here, and
  // both units see the abort, since only one of them can be busy.
  assign mem_div = (mem_entry[0].valid && is_iterative(
      mem_entry[0].dec.cls
  )) || (mem_entry[1].valid && is_iterative(
      mem_entry[1].dec.cls
  ));
  assign div_abort = stage_en && ((wb_redirect && mem_div) || div_flush || slave_refetch
                                  || ((irq_take_o || debug_enter) && div_entry_q.valid
                                      && !div_done));
  assign fpu_iter_abort_o = div_abort;
  assign fpu_iter_rm_o = fpu_rm_ex_o;
  assign fpu_iter_a_o = fpu_a_ex_o;
  assign fpu_iter_b_o = fpu_b_ex_o;

  // Result of the waiting entry
  assign div_done = div_done_unit || fpu_iter_done_i;
  assign div_result = (div_entry_q.dec.cls == CLASS_FPU_ITER) ? fpu_iter_result_i : div_result_unit;

  // Divides, fdiv.s and fsqrt.s in flight
  logic [NUM_PIPES-1:0] ex_iterative;
  logic [NUM_PIPES-1:0] mem_iterative;
  logic [NUM_PIPES-1:0] wb_iterative;

  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : gen_iterative
    assign ex_iterative[pipe]  = ex_entry[pipe].valid && is_iterative(ex_entry[pipe].dec.cls);
    assign mem_iterative[pipe] = mem_entry[pipe].valid && is_iterative(mem_entry[pipe].dec.cls);
    assign wb_iterative[pipe]  = wb_entry[pipe].valid && is_iterative(wb_entry[pipe].dec.cls);
  end

  assign div_busy = (ex_iterative != '0) || (mem_iterative != '0) || (wb_iterative != '0) ||
      div_entry_q.valid;

  // A CSR write of frm in EX, MEM or WB holds dynamic-rm float ops. CSR
  // instructions issue alone, so they sit in pipe 0.
  logic ex_frm_write;
  logic mem_frm_write;
  logic wb_frm_write;

  assign ex_frm_write = ex_entry[0].valid && writes_frm(
      ex_entry[0].dec.cls, ex_entry[0].dec.csr_write, ex_entry[0].dec.csr_addr
  );
  assign mem_frm_write = mem_entry[0].valid && writes_frm(
      mem_entry[0].dec.cls, mem_entry[0].dec.csr_write, mem_entry[0].dec.csr_addr
  );
  assign wb_frm_write = wb_entry[0].valid && writes_frm(
      wb_entry[0].dec.cls, wb_entry[0].dec.csr_write, wb_entry[0].dec.csr_addr
  );
  assign frm_write_busy = ex_frm_write || mem_frm_write || wb_frm_write;

  // wfi in EX, MEM or WB blocks issue
  assign wfi_busy = ((ex_entry[0].valid && (ex_entry[0].dec.cls == CLASS_SYSTEM) &&
      (ex_entry[0].dec.sys_op == SYS_WFI)) ||
      (mem_entry[0].valid && (mem_entry[0].dec.cls == CLASS_SYSTEM) &&
      (mem_entry[0].dec.sys_op == SYS_WFI)) ||
      (wb_entry[0].valid && (wb_entry[0].dec.cls == CLASS_SYSTEM) &&
       (wb_entry[0].dec.sys_op == SYS_WFI)));

endmodule
