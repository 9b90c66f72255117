// Back end of the hart: ID, EX, MEM and WB for two pipes.
// ID decodes both fetch slots and issues up to two instructions in program
// order, branches and jumps to pipe 0 and memory ops to pipe 1. EX bypasses
// operands from the MEM and WB stage registers and from last cycle's
// write-back, resolves branches and jalr and starts memory ops, and WB
// commits, writes registers, accesses CSRs and takes traps and interrupts.
// An interrupt entry redirects fetch to the vector table entry, and fetch
// reads the handler address from it on its own. Debug halts are taken in WB
// as well, and the register access port uses the register file and the CSR
// file while the hart is halted. A peripheral access goes to the master port
// from WB and holds the whole hart until its response.
module ams_backend
  import ams_pkg::*;
  import ams_backend_pkg::*;
  import ams_master_pkg::*;
#(
    parameter  int unsigned BTIC_ENTRIES = ams_pkg::BTIC_ENTRIES_DEFAULT,
    localparam int unsigned BTIC_INDEX_W = $clog2(BTIC_ENTRIES)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Slot cycle or peripheral wait: every state holds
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
    // Vector read: the redirect names a vector table entry, and fetch reports
    // the handler address it read (mtvec when the entry is bad)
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
    output logic                                      periph_stall_o
);

  localparam int unsigned NUM_PIPES = 2;
  localparam int unsigned NUM_READ = 4;

  // ---------------------------------------------------------------------------
  // Start, redirect and cycle count
  // ---------------------------------------------------------------------------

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
  logic            [31:0] commit_pc_q;
  logic                   commit_pc_we;
  logic            [31:0] commit_pc;

  assign stage_en = !freeze_i;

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
      if (wb_redirect && (!slave_refetch || wb_redirect_irq)) begin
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

  // ---------------------------------------------------------------------------
  // ID
  // ---------------------------------------------------------------------------

  decoded_t  [ISSUE_WIDTH-1:0]             decoded_raw;
  decoded_t  [ISSUE_WIDTH-1:0]             id_decoded;
  exc_t      [ISSUE_WIDTH-1:0]             id_exc;
  ex_entry_t [ISSUE_WIDTH-1:0]             id_slot;
  logic      [   NUM_READ-1:0][REG_AW-1:0] regfile_raddr;
  logic      [   NUM_READ-1:0][      31:0] regfile_rdata;
  logic      [ISSUE_WIDTH-1:0]             id_issue;
  logic                                    slot_a_pipe1;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                    issue_frozen;
  logic                                    issue_released;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    div_busy;
  logic                                    wfi_busy;
  logic                                    wfi_wait;
  logic                                    ex_itcm_load;
  logic                                    ex_itcm_store;
  logic      [ISSUE_WIDTH-1:0][      31:0] id_pc;
  logic      [ISSUE_WIDTH-1:0]             bp_match;
  logic      [ISSUE_WIDTH-1:0]             bp_debug;

  for (genvar slot = 0; slot < ISSUE_WIDTH; slot++) begin : gen_decode
    ams_decoder u_decoder (
        .instr_i  (fetch_instr_i[slot].instr),
        .decoded_o(decoded_raw[slot])
    );

    assign id_pc[slot] = fetch_instr_i[slot].pc;

    // A breakpoint match or an instruction access fault replaces the decode,
    // so the instruction issues alone and does nothing before it traps or
    // enters debug mode in WB. The match comes first.
    always_comb begin
      id_decoded[slot] = decoded_raw[slot];
      id_exc[slot]     = '0;
      if (bp_match[slot]) begin
        id_decoded[slot] = '0;
        id_decoded[slot].cls = CLASS_ILLEGAL;
        id_decoded[slot].compressed = fetch_instr_i[slot].compressed;
        if (bp_debug[slot]) begin
          id_exc[slot] = '{
              valid: 1'b1,
              cause: 5'(DEBUG_CAUSE_TRIGGER),
              tval: 32'd0,
              ecc: 1'b0,
              debug: 1'b1
          };
        end else begin
          id_exc[slot] = '{
              valid: 1'b1,
              cause: EXC_BREAKPOINT,
              tval: fetch_instr_i[slot].pc,
              ecc: 1'b0,
              debug: 1'b0
          };
        end
      end else if (fetch_instr_i[slot].fault) begin
        id_decoded[slot] = '0;
        id_decoded[slot].cls = CLASS_ILLEGAL;
        id_decoded[slot].compressed = fetch_instr_i[slot].compressed;
        id_exc[slot] = '{
            valid: 1'b1,
            cause: EXC_INSTR_ACCESS,
            tval:
            fetch_instr_i[slot].fault_upper
            ?
            fetch_instr_i[slot].pc + 32'd2
            :
            fetch_instr_i[slot].pc,
            ecc: fetch_instr_i[slot].fault_ecc,
            debug: 1'b0
        };
      end else if (decoded_raw[slot].cls == CLASS_ILLEGAL) begin
        id_exc[slot] = '{
            valid: 1'b1,
            cause: EXC_ILLEGAL,
            tval: fetch_instr_i[slot].instr,
            ecc: 1'b0,
            debug: 1'b0
        };
      end
    end

    assign regfile_raddr[2*slot+1] = id_decoded[slot].rs2;

    always_comb begin
      id_slot[slot] = '0;
      id_slot[slot].valid = id_issue[slot];
      id_slot[slot].slot_b = (slot == 1);
      id_slot[slot].pc = fetch_instr_i[slot].pc;
      id_slot[slot].instr = fetch_instr_i[slot].instr;
      id_slot[slot].pred_taken = (id_decoded[slot].cls == CLASS_JAL) ||
          ((id_decoded[slot].cls == CLASS_BRANCH) && fetch_instr_i[slot].pred_taken);
      id_slot[slot].dec = id_decoded[slot];
      id_slot[slot].rs1_value = regfile_rdata[2*slot];
      id_slot[slot].rs2_value = regfile_rdata[2*slot+1];
      id_slot[slot].exc = id_exc[slot];
    end
  end

  // The register port reads through slot A's first port while the hart is
  // halted and nothing issues
  logic              debug_gpr_read;
  logic [REG_AW-1:0] debug_gpr_addr;
  logic              debug_issue_hold;
  logic              debug_issue_single;

  assign regfile_raddr[0] = debug_gpr_read ? debug_gpr_addr : id_decoded[0].rs1;
  assign regfile_raddr[2] = id_decoded[1].rs1;

  ams_issue u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .hold_i           (freeze_i),
      .run_i            (running_q),
      .fetch_instr_i    (fetch_instr_i),
      .decoded_i        (id_decoded),
      .redirect_valid_i (redirect_q.valid),
      .div_busy_i       (div_busy || wfi_busy),
      .ex_itcm_load_i   (ex_itcm_load),
      .ex_itcm_store_i  (ex_itcm_store),
      .ex_redirect_i    (ex_redirect),
      .wb_redirect_i    (wb_redirect),
      .wb_anchor_early_i(slave_refetch),
      .irq_entry_i      (wb_redirect_irq),
      .debug_hold_i     (debug_issue_hold),
      .single_i         (debug_issue_single),
      .issue_o          (id_issue),
      .slot_a_pipe1_o   (slot_a_pipe1),
      .frozen_o         (issue_frozen),
      .released_o       (issue_released)
  );

  assign fetch_issue_cnt_o = 2'(id_issue[0]) + 2'(id_issue[1]);

  // Register file
  logic [NUM_PIPES-1:0]             regfile_we;
  logic [NUM_PIPES-1:0][REG_AW-1:0] regfile_waddr;
  logic [NUM_PIPES-1:0][      31:0] regfile_wdata;

  ams_regfile u_regfile (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .raddr_i(regfile_raddr),
      .rdata_o(regfile_rdata),
      .we_i   (regfile_we),
      .waddr_i(regfile_waddr),
      .wdata_i(regfile_wdata)
  );

  // ---------------------------------------------------------------------------
  // ID to EX
  // ---------------------------------------------------------------------------

  ex_entry_t [NUM_PIPES-1:0] ex_q;
  ex_entry_t [NUM_PIPES-1:0] ex_d;

  // The group issued while a redirect is being registered is younger than
  // the redirecting instruction and never enters EX
  always_comb begin
    ex_d[0] = slot_a_pipe1 ? id_slot[1] : id_slot[0];
    ex_d[1] = slot_a_pipe1 ? id_slot[0] : id_slot[1];
    if (wb_redirect || ex_redirect) begin
      ex_d[0].valid = 1'b0;
      ex_d[1].valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_q <= '0;
    end else if (stage_en) begin
      ex_q <= ex_d;
    end
  end

  // BTIC hit bit of each transfer, beside the stage registers
  logic [NUM_PIPES-1:0] ex_btic_hit_q;
  logic [NUM_PIPES-1:0] mem_btic_hit_q;
  logic [NUM_PIPES-1:0] wb_btic_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_btic_hit_q <= '0;
    end else if (stage_en) begin
      ex_btic_hit_q[0] <= fetch_instr_i[slot_a_pipe1].btic_hit;
      ex_btic_hit_q[1] <= fetch_instr_i[!slot_a_pipe1].btic_hit;
    end
  end

  // ---------------------------------------------------------------------------
  // EX
  // ---------------------------------------------------------------------------

  pipe_entry_t [NUM_PIPES-1:0]       mem_q;
  pipe_entry_t [NUM_PIPES-1:0]       mem_d;
  pipe_entry_t [NUM_PIPES-1:0]       wb_q;
  pipe_entry_t [NUM_PIPES-1:0]       wb_d;
  pipe_entry_t [NUM_PIPES-1:0]       wb_view;
  logic                              periph_blocking;
  logic        [         31:0]       periph_load_data;
  write_t      [NUM_PIPES-1:0]       last_write_q;
  logic        [NUM_PIPES-1:0][31:0] ex_rs1;
  logic        [NUM_PIPES-1:0][31:0] ex_rs2;
  logic        [NUM_PIPES-1:0][31:0] ex_alu_a;
  logic        [NUM_PIPES-1:0][31:0] ex_alu_b;
  alu_op_e     [NUM_PIPES-1:0]       ex_alu_op;
  logic        [NUM_PIPES-1:0][31:0] ex_alu_result;
  logic        [NUM_PIPES-1:0]       ex_live;
  logic                              ex_branch_taken;
  logic        [         31:0]       ex_target_base;
  logic        [         31:0]       ex_target_sum;
  logic                              ex_mispredict;
  logic                              ex_kill_slot_b;
  logic        [         31:0]       ex_mem_addr;
  logic                              lsu_ex_valid;
  logic                              lsu_misaligned;
  logic                              lsu_fault;
  logic                              lsu_itcm;
  logic                              lsu_periph;
  logic        [         31:0]       lsu_load_data;
  logic                              lsu_ecc_fault;
  logic                              lsu_pmp_fault;
  priv_e                             csr_data_priv;
  logic        [         15:0][ 7:0] csr_pmp_cfg;
  logic        [         15:0][31:0] csr_pmp_addr;
  logic        [         31:0]       lsu_check_addr;
  logic                              lsu_check_read;
  logic                              lsu_check_write;
  priv_e                             lsu_check_priv;
  logic                              pmp_lsu_allow;

  // Only M and U exist. The select keeps the privilege that the PMP sees to
  // those two even before the privilege flops are first reset.
  function automatic priv_e pmp_priv(priv_e priv);
    return (priv == PRIV_M) ? PRIV_M : PRIV_U;
  endfunction

  // PMP check of the data access in MEM
  ams_pmp #(
      .ENTRIES(16)
  ) u_data_pmp (
      .cfg_i        (csr_pmp_cfg),
      .addr_i       (csr_pmp_addr),
      .priv_i       (pmp_priv(lsu_check_priv)),
      .check_addr_i (lsu_check_addr),
      .check_size_i (2'd2),
      .check_exec_i (1'b0),
      .check_read_i (lsu_check_read),
      .check_write_i(lsu_check_write),
      .allow_o      (pmp_lsu_allow)
  );

  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : gen_ex
    ams_ex_bypass u_bypass_rs1 (
        .rs_i           (ex_q[pipe].dec.rs1),
        .regfile_value_i(ex_q[pipe].rs1_value),
        .mem_i          (mem_q),
        .wb_i           (wb_view),
        .last_write_i   (last_write_q),
        .value_o        (ex_rs1[pipe])
    );

    ams_ex_bypass u_bypass_rs2 (
        .rs_i           (ex_q[pipe].dec.rs2),
        .regfile_value_i(ex_q[pipe].rs2_value),
        .mem_i          (mem_q),
        .wb_i           (wb_view),
        .last_write_i   (last_write_q),
        .value_o        (ex_rs2[pipe])
    );

    // Links use the ALU as pc plus length
    always_comb begin
      ex_alu_op[pipe] = ex_q[pipe].dec.alu_op;
      unique case (ex_q[pipe].dec.src_a)
        SRC_A_PC:   ex_alu_a[pipe] = ex_q[pipe].pc;
        SRC_A_ZERO: ex_alu_a[pipe] = 32'd0;
        default:    ex_alu_a[pipe] = ex_rs1[pipe];
      endcase
      ex_alu_b[pipe] = ex_q[pipe].dec.src_b_imm ? ex_q[pipe].dec.imm : ex_rs2[pipe];
      if ((ex_q[pipe].dec.cls == CLASS_JAL) || (ex_q[pipe].dec.cls == CLASS_JALR)) begin
        ex_alu_op[pipe] = ALU_ADD;
        ex_alu_a[pipe]  = ex_q[pipe].pc;
        ex_alu_b[pipe]  = instr_length(ex_q[pipe].dec.compressed);
      end
    end

    ams_alu u_alu (
        .op_i    (ex_alu_op[pipe]),
        .a_i     (ex_alu_a[pipe]),
        .b_i     (ex_alu_b[pipe]),
        .result_o(ex_alu_result[pipe])
    );
  end

  // Branch unit, pipe 0
  ams_branch_cmp u_branch_cmp (
      .op_i   (ex_q[0].dec.br_op),
      .a_i    (ex_rs1[0]),
      .b_i    (ex_rs2[0]),
      .taken_o(ex_branch_taken)
  );

  assign ex_target_base = (ex_q[0].dec.cls == CLASS_JALR) ? ex_rs1[0] : ex_q[0].pc;
  assign ex_target_sum  = ex_target_base + ex_q[0].dec.imm;

  always_comb begin
    ex_mispredict      = 1'b0;
    ex_redirect_target = ex_target_sum;
    if (ex_q[0].dec.cls == CLASS_JALR) begin
      ex_mispredict      = 1'b1;
      ex_redirect_target = {ex_target_sum[31:1], 1'b0};
    end else if (ex_q[0].dec.cls == CLASS_BRANCH) begin
      ex_mispredict = ex_branch_taken != ex_q[0].pred_taken;
      ex_redirect_target = ex_branch_taken ? ex_target_sum :
          ex_q[0].pc + instr_length(ex_q[0].dec.compressed);
    end
  end

  assign ex_redirect = stage_en && ex_q[0].valid && !ex_q[0].exc.valid && ex_mispredict &&
      !wb_redirect;
  assign ex_kill_slot_b = ex_redirect && ex_q[1].slot_b;

  // An instruction in EX goes on unless a WB redirect flushes it or the
  // branch of its own group redirects
  assign ex_live[0] = ex_q[0].valid && !wb_redirect;
  assign ex_live[1] = ex_q[1].valid && !wb_redirect && !ex_kill_slot_b;

  // Load-store unit, pipe 1
  assign ex_mem_addr = ex_rs1[1] + ex_q[1].dec.imm;
  assign lsu_ex_valid = ex_live[1] && is_mem(ex_q[1].dec.cls) && !ex_q[1].exc.valid;
  assign ex_itcm_load = lsu_ex_valid && lsu_itcm && (ex_q[1].dec.cls == CLASS_LOAD);
  assign ex_itcm_store = lsu_ex_valid && lsu_itcm && (ex_q[1].dec.cls == CLASS_STORE);

  ams_lsu u_lsu (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .en_i             (stage_en),
      .ex_valid_i       (lsu_ex_valid),
      .ex_store_i       (ex_q[1].dec.cls == CLASS_STORE),
      .ex_size_i        (ex_q[1].dec.mem_size),
      .ex_unsigned_i    (ex_q[1].dec.mem_unsigned),
      .ex_addr_i        (ex_mem_addr),
      .ex_store_data_i  (ex_rs2[1]),
      .ex_priv_i        (csr_data_priv),
      .ex_misaligned_o  (lsu_misaligned),
      .ex_fault_o       (lsu_fault),
      .ex_itcm_o        (lsu_itcm),
      .ex_periph_o      (lsu_periph),
      .mem_kill_i       (wb_redirect),
      .mem_load_data_o  (lsu_load_data),
      .mem_ecc_fault_o  (lsu_ecc_fault),
      .mem_pmp_fault_o  (lsu_pmp_fault),
      .mem_check_addr_o (lsu_check_addr),
      .mem_check_read_o (lsu_check_read),
      .mem_check_write_o(lsu_check_write),
      .mem_check_priv_o (lsu_check_priv),
      .mem_check_allow_i(pmp_lsu_allow),
      .itcm_req_o       (itcm_req_o),
      .itcm_gnt_i       (itcm_gnt_i),
      .itcm_even_rdata_i(itcm_even_rdata_i),
      .itcm_odd_rdata_i (itcm_odd_rdata_i),
      .itcm_snoop_i     (itcm_snoop_i),
      .itcm_ecc_o       (itcm_ecc_o),
      .dtcm_req_o       (dtcm_req_o),
      .dtcm_gnt_i       (dtcm_gnt_i),
      .dtcm_rdata_i     (dtcm_rdata_i),
      .dtcm_snoop_i     (dtcm_snoop_i),
      .dtcm_ecc_o       (dtcm_ecc_o)
  );

  // Multiplier and divider take their operands from the pipe they issued in
  logic               ex_mul_pipe;
  logic               ex_div_pipe;
  /* verilator lint_off UNUSEDSIGNAL */
  logic               mul_valid_wb;
  logic               div_busy_unit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [31:0] mul_result_wb;
  logic               div_start;
  logic               div_abort;
  logic               div_done;
  logic        [31:0] div_result;
  logic               div_wait;
  logic               div_flush;
  logic               mem_div;
  pipe_entry_t        div_entry_q;

  assign ex_mul_pipe = ex_q[1].valid && (ex_q[1].dec.cls == CLASS_MUL);
  assign ex_div_pipe = ex_q[1].valid && (ex_q[1].dec.cls == CLASS_DIV);

  ams_mul u_mul (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (stage_en),
      .valid_ex_i (ex_live[ex_mul_pipe] && (ex_q[ex_mul_pipe].dec.cls == CLASS_MUL)),
      .op_ex_i    (ex_q[ex_mul_pipe].dec.md_op),
      .a_ex_i     (ex_rs1[ex_mul_pipe]),
      .b_ex_i     (ex_rs2[ex_mul_pipe]),
      .valid_wb_o (mul_valid_wb),
      .result_wb_o(mul_result_wb)
  );

  assign div_start = stage_en && ex_live[ex_div_pipe] &&
      (ex_q[ex_div_pipe].dec.cls == CLASS_DIV) && !ex_redirect;

  ams_div u_div (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (stage_en),
      .start_i (div_start),
      .op_i    (ex_q[ex_div_pipe].dec.md_op),
      .a_i     (ex_rs1[ex_div_pipe]),
      .b_i     (ex_rs2[ex_div_pipe]),
      .abort_i (div_abort),
      .busy_o  (div_busy_unit),
      .done_o  (div_done),
      .result_o(div_result)
  );

  // Next pc in program flow, kept for a slave refetch
  logic [NUM_PIPES-1:0][31:0] ex_next_pc;
  logic [NUM_PIPES-1:0][31:0] mem_next_pc_q;
  logic [NUM_PIPES-1:0][31:0] wb_next_pc_q;
  logic                       mem_itcm_store_q;
  logic                       wb_itcm_store_q;

  always_comb begin
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      ex_next_pc[pipe] = ex_q[pipe].pc + instr_length(ex_q[pipe].dec.compressed);
    end
    if (ex_q[0].dec.cls == CLASS_JALR) begin
      ex_next_pc[0] = {ex_target_sum[31:1], 1'b0};
    end else if ((ex_q[0].dec.cls == CLASS_JAL)
                 || ((ex_q[0].dec.cls == CLASS_BRANCH) && ex_branch_taken)) begin
      ex_next_pc[0] = ex_target_sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_btic_hit_q   <= '0;
      wb_btic_hit_q    <= '0;
      mem_next_pc_q    <= '0;
      wb_next_pc_q     <= '0;
      mem_itcm_store_q <= 1'b0;
      wb_itcm_store_q  <= 1'b0;
    end else if (stage_en) begin
      mem_btic_hit_q   <= ex_btic_hit_q;
      mem_next_pc_q    <= ex_next_pc;
      mem_itcm_store_q <= ex_itcm_store;
      if (!wfi_wait) begin
        wb_btic_hit_q   <= mem_btic_hit_q;
        wb_next_pc_q    <= mem_next_pc_q;
        wb_itcm_store_q <= mem_itcm_store_q;
      end
    end
  end

  // EX to MEM
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : gen_ex_mem
    always_comb begin
      mem_d[pipe]             = '0;
      mem_d[pipe].valid       = ex_live[pipe];
      mem_d[pipe].slot_b      = ex_q[pipe].slot_b;
      mem_d[pipe].pc          = ex_q[pipe].pc;
      mem_d[pipe].instr       = ex_q[pipe].instr;
      mem_d[pipe].pred_taken  = ex_q[pipe].pred_taken;
      mem_d[pipe].ex_redirect = (pipe == 0) && ex_mispredict;
      mem_d[pipe].dec         = ex_q[pipe].dec;
      mem_d[pipe].result      = ex_alu_result[pipe];
      mem_d[pipe].operand     = ex_q[pipe].dec.csr_imm ? 32'(ex_q[pipe].dec.rs1) : ex_rs1[pipe];
      mem_d[pipe].exc         = ex_q[pipe].exc;
      if (pipe == 1) begin
        mem_d[pipe].mem_addr   = ex_mem_addr;
        mem_d[pipe].store_data = ex_rs2[pipe];
        mem_d[pipe].periph     = lsu_ex_valid && lsu_periph;
        mem_d[pipe].priv_m     = csr_data_priv == PRIV_M;
        if (lsu_ex_valid && lsu_misaligned) begin
          mem_d[pipe].exc = '{
              valid: 1'b1,
              cause:
              (
              ex_q[pipe].dec.cls == CLASS_STORE
              ) ?
              EXC_STORE_MISALIGNED
              :
              EXC_LOAD_MISALIGNED,
              tval: ex_mem_addr,
              ecc: 1'b0,
              debug: 1'b0
          };
        end else if (lsu_ex_valid && lsu_fault) begin
          mem_d[pipe].exc = '{
              valid: 1'b1,
              cause: (ex_q[pipe].dec.cls == CLASS_STORE) ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS,
              tval: ex_mem_addr,
              ecc: 1'b0,
              debug: 1'b0
          };
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_q <= '0;
    end else if (stage_en) begin
      mem_q <= mem_d;
    end
  end

  // ---------------------------------------------------------------------------
  // MEM
  // ---------------------------------------------------------------------------

  always_comb begin
    wb_d = mem_q;
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      wb_d[pipe].valid = mem_q[pipe].valid && !wb_redirect;
    end
    if (mem_q[1].dec.cls == CLASS_LOAD) begin
      wb_d[1].result = lsu_load_data;
    end
    // A PMP refusal and an uncorrectable word give the same access fault, and
    // only the uncorrectable word raises the error pulse
    if (is_mem(mem_q[1].dec.cls) && !mem_q[1].exc.valid && (lsu_ecc_fault || lsu_pmp_fault)) begin
      wb_d[1].exc = '{
          valid: 1'b1,
          cause: (mem_q[1].dec.cls == CLASS_STORE) ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS,
          tval: mem_q[1].mem_addr,
          ecc: lsu_ecc_fault,
          debug: 1'b0
      };
    end
  end

  // A waiting wfi stays in WB, and issue is blocked behind it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_q <= '0;
    end else if (stage_en && !wfi_wait) begin
      wb_q <= wb_d;
    end
  end

  // ---------------------------------------------------------------------------
  // WB: peripheral access
  // ---------------------------------------------------------------------------

  // The access goes out unless it or the older instruction of its pair traps.
  // Pipe 0 can hold only an instruction without a memory op beside it.
  assign periph_live = wb_q[1].valid && wb_q[1].periph && !wb_q[1].exc.valid &&
      !(wb_q[1].slot_b && wb_q[0].valid && wb_q[0].exc.valid);
  assign periph_blocking = periph_live && !periph_rsp_i.valid;
  assign periph_stall_o = periph_blocking;
  assign periph_ack_o = periph_live && periph_rsp_i.valid && !freeze_i;

  always_comb begin
    periph_req_o        = '0;
    periph_req_o.valid  = periph_live;
    periph_req_o.write  = wb_q[1].dec.cls == CLASS_STORE;
    periph_req_o.addr   = wb_q[1].mem_addr;
    periph_req_o.size   = wb_q[1].dec.mem_size;
    periph_req_o.priv_m = wb_q[1].priv_m;
    if (periph_req_o.write) begin
      periph_req_o.wdata =
          lane_data(wb_q[1].dec.mem_size, wb_q[1].mem_addr[1:0], wb_q[1].store_data);
      periph_req_o.wstrb = lane_strobe(wb_q[1].dec.mem_size, wb_q[1].mem_addr[1:0]);
    end
  end

  // WB as commit and the EX bypass see it: a peripheral load carries the bus
  // data in its response cycle, and an error response is an access fault
  assign periph_load_data = load_extend(
      wb_q[1].dec.mem_size, wb_q[1].dec.mem_unsigned, wb_q[1].mem_addr[1:0], periph_rsp_i.rdata
  );

  always_comb begin
    wb_view = wb_q;
    if (wb_q[1].periph && (wb_q[1].dec.cls == CLASS_LOAD)) begin
      wb_view[1].result = periph_load_data;
    end
    if (periph_live && periph_rsp_i.valid && periph_rsp_i.error) begin
      wb_view[1].exc = '{
          valid: 1'b1,
          cause: (wb_q[1].dec.cls == CLASS_STORE) ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS,
          tval: wb_q[1].mem_addr,
          ecc: 1'b0,
          debug: 1'b0
      };
    end
  end

  // ---------------------------------------------------------------------------
  // WB
  // ---------------------------------------------------------------------------

  logic                      csr_valid;
  csr_op_e                   csr_op;
  logic         [11:0]       csr_addr;
  logic         [31:0]       csr_operand;
  logic                      csr_write;
  logic         [31:0]       csr_rdata;
  logic                      csr_illegal;
  logic                      csr_refetch;
  logic                      csr_trap;
  logic         [ 4:0]       csr_trap_cause;
  logic         [31:0]       csr_trap_epc;
  logic         [31:0]       csr_trap_tval;
  logic                      csr_mret;
  logic         [31:0]       csr_mtvec;
  logic         [31:0]       csr_mepc;
  priv_e                     csr_priv;
  logic         [ 1:0]       retire_cnt;
  perf_events_t              perf_events;
  perf_events_t              csr_events;
  logic                      csr_trap_interrupt;
  logic                      wb_trap;
  logic         [ 4:0]       wb_trap_cause;
  logic         [31:0]       wb_trap_tval;
  logic                      wb_ecc_uncorrectable;
  logic                      csr_irq_enabled;
  logic                      csr_mret_irq_enabled;
  logic                      irq_slot_hold;
  logic                      vector_fault;
  logic         [31:0]       vector_entry_q;
  logic                      irq_entry_busy;

  // CSR access of the instruction in WB, before the register port's
  logic                      wb_csr_valid;
  csr_op_e                   wb_csr_op;
  logic         [11:0]       wb_csr_addr;
  logic         [31:0]       wb_csr_operand;
  logic                      wb_csr_write;

  // Register writes of WB, before the register port's
  logic         [ 1:0]       commit_we;
  logic         [ 1:0][ 4:0] commit_waddr;
  logic         [ 1:0][31:0] commit_wdata;

  // Debug
  logic                      debug_halt_pending;
  logic         [ 2:0]       debug_halt_cause;
  logic                      debug_resume_ready;
  logic                      debug_enter;
  logic         [ 2:0]       debug_cause;
  logic                      debug_resume;
  priv_e                     debug_resume_priv;
  logic         [31:0]       debug_dpc;
  logic                      debug_ebreakm;
  logic                      debug_ebreaku;
  logic                      debug_irq_block;
  logic                      debug_csr_hit;
  logic         [31:0]       debug_csr_rdata;
  logic                      debug_csr_we;
  logic         [31:0]       debug_csr_wdata;
  logic                      debug_reg_csr_valid;
  logic         [11:0]       debug_reg_csr_addr;
  logic                      debug_reg_csr_write;
  logic         [31:0]       debug_reg_csr_wdata;
  logic                      debug_gpr_we;
  logic         [31:0]       debug_gpr_wdata;

  // mstatus.MIE reaches the take decision through irq_enabled
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      csr_mstatus_mie;
  /* verilator lint_on UNUSEDSIGNAL */


  ams_wb_commit u_wb_commit (
      .hold_i              (freeze_i),
      .cycle_i             (cycle_q),
      .wb_i                (wb_view),
      .wb_btic_hit_i       (wb_btic_hit_q),
      .wb_next_pc_i        (wb_next_pc_q),
      .wb_itcm_store_i     (wb_itcm_store_q),
      .slave_refetch_i     (slave_refetch),
      .refetch_after_i     (slave_refetch_late),
      .commit_pc_i         (commit_pc_q),
      .mul_result_i        (mul_result_wb),
      .div_entry_i         (div_entry_q),
      .div_done_i          (div_done),
      .div_result_i        (div_result),
      .ecc_corrected_i     (ecc_corrected_i),
      .irq_req_i           (irq_req_i),
      .irq_chain_i         (irq_chain_i),
      .irq_vector_i        (irq_vector_i),
      .irq_wake_i          (irq_wake_i),
      .irq_csr_hit_i       (irq_csr_hit_i),
      .irq_enabled_i       (csr_irq_enabled),
      .mret_irq_enabled_i  (csr_mret_irq_enabled),
      .irq_take_o          (irq_take_o),
      .irq_chain_take_o    (irq_chain_take_o),
      .irq_exception_o     (irq_exception_o),
      .irq_slot_hold_o     (irq_slot_hold),
      .wfi_wait_o          (wfi_wait),
      .irq_entry_busy_i    (irq_entry_busy),
      .debug_halt_pending_i(debug_halt_pending),
      .debug_halt_cause_i  (debug_halt_cause),
      .debug_resume_ready_i(debug_resume_ready),
      .debug_dpc_i         (debug_dpc),
      .debug_ebreakm_i     (debug_ebreakm),
      .debug_ebreaku_i     (debug_ebreaku),
      .debug_irq_block_i   (debug_irq_block),
      .debug_enter_o       (debug_enter),
      .debug_cause_o       (debug_cause),
      .debug_resume_o      (debug_resume),
      .csr_valid_o         (wb_csr_valid),
      .csr_op_o            (wb_csr_op),
      .csr_addr_o          (wb_csr_addr),
      .csr_operand_o       (wb_csr_operand),
      .csr_write_o         (wb_csr_write),
      .csr_rdata_i         (csr_rdata),
      .csr_illegal_i       (csr_illegal),
      .csr_refetch_i       (csr_refetch),
      .trap_o              (wb_trap),
      .trap_interrupt_o    (csr_trap_interrupt),
      .trap_cause_o        (wb_trap_cause),
      .trap_epc_o          (csr_trap_epc),
      .trap_tval_o         (wb_trap_tval),
      .mret_o              (csr_mret),
      .mtvec_i             (csr_mtvec),
      .mepc_i              (csr_mepc),
      .priv_i              (csr_priv),
      .retire_cnt_o        (retire_cnt),
      .events_o            (perf_events),
      .we_o                (commit_we),
      .waddr_o             (commit_waddr),
      .wdata_o             (commit_wdata),
      .redirect_o          (wb_redirect),
      .redirect_irq_o      (wb_redirect_irq),
      .redirect_target_o   (wb_redirect_target),
      .commit_pc_we_o      (commit_pc_we),
      .commit_pc_o         (commit_pc),
      .btic_commit_o       (btic_commit_o),
      .btic_flush_o        (btic_flush_o),
      .div_wait_o          (div_wait),
      .div_flush_o         (div_flush),
      .ecc_uncorrectable_o (wb_ecc_uncorrectable),
      .commit_trace_o      (commit_trace_o)
  );

  // Interrupt entries. The vector read comes back in the third cycle after
  // the redirect, long before anything can commit or trap again, so a bad
  // entry reuses the trap inputs of the CSR file in that cycle.
  assign vector_fault = stage_en && vector_done_i && vector_fault_i;

  always_comb begin
    csr_trap       = wb_trap;
    csr_trap_cause = wb_trap_cause;
    csr_trap_tval  = wb_trap_tval;
    if (vector_fault) begin
      csr_trap_cause = EXC_INSTR_ACCESS;
      csr_trap_tval  = vector_entry_q;
    end
  end

  assign ecc_uncorrectable_o = wb_ecc_uncorrectable || (vector_fault && vector_ecc_i);
  assign irq_mret_o          = stage_en && csr_mret;
  assign fetch_trap_vector_o = csr_mtvec;

  // Vector table entry of the entry in progress, for mtval
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vector_entry_q <= '0;
    end else if (stage_en && wb_redirect && wb_redirect_irq) begin
      vector_entry_q <= wb_redirect_target;
    end
  end

  // Slots are held off from the take to the handler's issue
  logic [2:0] irq_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_window_q <= '0;
    end else if (stage_en && wb_redirect && wb_redirect_irq) begin
      irq_window_q <= 3'(IRQ_ENTRY_CYCLES);
    end else if (irq_window_q != '0) begin
      irq_window_q <= irq_window_q - 1'b1;
    end
  end

  // A take due during a peripheral wait happens in the response cycle, so
  // slots are held only from then on
  assign slot_hold_o = (irq_slot_hold && !periph_blocking) || (irq_window_q != '0);
  assign irq_entry_busy = irq_window_q != '0;

  // ---------------------------------------------------------------------------
  // Debug
  // ---------------------------------------------------------------------------

  ams_debug u_debug (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .en_i             (stage_en),
      .run_i            (running_q),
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
      .issue_hold_o     (debug_issue_hold),
      .issue_single_o   (debug_issue_single),
      .issue_i          (id_issue[0]),
      .issue_drop_i     (wb_redirect || ex_redirect),
      .refetch_i        (slave_refetch),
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
      .reg_gpr_rdata_i  (regfile_rdata[0]),
      .reg_gpr_we_o     (debug_gpr_we),
      .reg_gpr_wdata_o  (debug_gpr_wdata),
      .id_pc_i          (id_pc),
      .bp_match_o       (bp_match),
      .bp_debug_o       (bp_debug)
  );

  // The register port takes the CSR port and write port 0. WB is empty
  // while the hart is halted, so neither is in use then.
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
    regfile_we    = commit_we;
    regfile_waddr = commit_waddr;
    regfile_wdata = commit_wdata;
    if (debug_gpr_we) begin
      regfile_we[0]    = 1'b1;
      regfile_waddr[0] = debug_gpr_addr;
      regfile_wdata[0] = debug_gpr_wdata;
    end
  end

  // pc after the last commit; the boot address before the first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pc_q <= '0;
    end else if (start_i && !running_q) begin
      commit_pc_q <= boot_addr_i;
    end else if (stage_en && vector_done_i) begin
      commit_pc_q <= vector_target_i;
    end else if (commit_pc_we) begin
      commit_pc_q <= commit_pc;
    end
  end

  // Fills of transfers that have not committed are dropped by every redirect.
  // A transfer that missed reaches WB before its target can issue, so none
  // is older than an EX redirect and still in flight.
  assign btic_discard_o = stage_en && (wb_redirect || ex_redirect);

  ams_csr #(
      .BticEntries(BTIC_ENTRIES)
  ) u_csr (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .en_i                (stage_en),
      .run_i               (running_q),
      .hart_id_i           (hart_id_i),
      .csr_valid_i         (csr_valid),
      .csr_op_i            (csr_op),
      .csr_addr_i          (csr_addr),
      .csr_operand_i       (csr_operand),
      .csr_write_i         (csr_write),
      .csr_rdata_o         (csr_rdata),
      .csr_illegal_o       (csr_illegal),
      .csr_refetch_o       (csr_refetch),
      .trap_i              (csr_trap),
      .trap_interrupt_i    (csr_trap_interrupt),
      .trap_cause_i        (csr_trap_cause),
      .trap_epc_i          (csr_trap_epc),
      .trap_tval_i         (csr_trap_tval),
      .mret_i              (csr_mret),
      .chain_i             (irq_chain_take_o),
      .vector_fault_i      (vector_fault),
      .debug_enter_i       (debug_enter),
      .debug_resume_i      (debug_resume),
      .debug_resume_priv_i (debug_resume_priv),
      .debug_csr_hit_i     (debug_csr_hit),
      .debug_csr_rdata_i   (debug_csr_rdata),
      .debug_csr_we_o      (debug_csr_we),
      .debug_csr_wdata_o   (debug_csr_wdata),
      .mtvec_o             (csr_mtvec),
      .mepc_o              (csr_mepc),
      .priv_o              (csr_priv),
      .data_priv_o         (csr_data_priv),
      .mstatus_mie_o       (csr_mstatus_mie),
      .irq_enabled_o       (csr_irq_enabled),
      .mret_irq_enabled_o  (csr_mret_irq_enabled),
      .pmp_cfg_o           (csr_pmp_cfg),
      .pmp_addr_o          (csr_pmp_addr),
      .retire_cnt_i        (retire_cnt),
      .events_i            (csr_events),
      .arb_slot_mode_o     (arb_slot_mode_o),
      .slot_count_i        (slot_count_i),
      .itcm_capture_i      (itcm_capture_i),
      .dtcm_capture_i      (dtcm_capture_i),
      .itcm_capture_clear_o(itcm_capture_clear_o),
      .dtcm_capture_clear_o(dtcm_capture_clear_o),
      .btic_index_o        (btic_csr_index_o),
      .btic_tag_we_o       (btic_csr_we_o),
      .btic_tag_wdata_o    (btic_csr_wdata_o),
      .btic_tag_rdata_i    (btic_csr_rdata_i),
      .irq_csr_valid_o     (irq_csr_valid_o),
      .irq_csr_wdata_o     (irq_csr_wdata_o),
      .irq_csr_rdata_i     (irq_csr_rdata_i),
      .irq_csr_hit_i       (irq_csr_hit_i),
      .irq_pending_i       (irq_req_i)
  );

  // Slave slots come from the top level, and count in frozen cycles too
  always_comb begin
    csr_events           = perf_events;
    csr_events.slot_used = slot_used_i;
  end

  assign irq_csr_addr_o  = csr_addr;
  assign priv_o          = pmp_priv(csr_priv);
  assign pmp_cfg_o       = csr_pmp_cfg;
  assign pmp_addr_o      = csr_pmp_addr;
  assign irq_csr_write_o = csr_write;

  // Last cycle's write-back for the EX bypass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_write_q <= '0;
    end else if (stage_en) begin
      for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
        last_write_q[pipe] <= '{
            valid: regfile_we[pipe],
            rd: regfile_waddr[pipe],
            data: regfile_wdata[pipe]
        };
      end
    end
  end

  // Divide waiting for its result after WB
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_entry_q <= '0;
    end else if (stage_en) begin
      if (slave_refetch || irq_take_o || debug_enter) begin
        div_entry_q.valid <= 1'b0;
      end else if (div_wait) begin
        div_entry_q <= (wb_q[1].valid && (wb_q[1].dec.cls == CLASS_DIV)) ? wb_q[1] : wb_q[0];
      end else if (div_done) begin
        div_entry_q.valid <= 1'b0;
      end
    end
  end

  // A WB redirect drops a divide still in MEM, or one in WB behind the trap
  assign mem_div = (mem_q[0].valid && (mem_q[0].dec.cls == CLASS_DIV)) ||
      (mem_q[1].valid && (mem_q[1].dec.cls == CLASS_DIV));
  assign div_abort = stage_en && ((wb_redirect && mem_div) || div_flush || slave_refetch
                                  || ((irq_take_o || debug_enter) && div_entry_q.valid
                                      && !div_done));

  assign div_busy = (ex_q[0].valid && (ex_q[0].dec.cls == CLASS_DIV)) ||
      (ex_q[1].valid && (ex_q[1].dec.cls == CLASS_DIV)) ||
      (mem_q[0].valid && (mem_q[0].dec.cls == CLASS_DIV)) ||
      (mem_q[1].valid && (mem_q[1].dec.cls == CLASS_DIV)) ||
      (wb_q[0].valid && (wb_q[0].dec.cls == CLASS_DIV)) ||
      (wb_q[1].valid && (wb_q[1].dec.cls == CLASS_DIV)) || div_entry_q.valid;

  // wfi in EX, MEM or WB blocks issue
  assign wfi_busy = ((ex_q[0].valid && (ex_q[0].dec.cls == CLASS_SYSTEM) &&
      (ex_q[0].dec.sys_op == SYS_WFI)) ||
      (mem_q[0].valid && (mem_q[0].dec.cls == CLASS_SYSTEM) &&
      (mem_q[0].dec.sys_op == SYS_WFI)) ||
      (wb_q[0].valid && (wb_q[0].dec.cls == CLASS_SYSTEM) && (wb_q[0].dec.sys_op == SYS_WFI)));

  assign sleep_o = wfi_wait;

endmodule
