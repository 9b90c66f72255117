// Register stacking sequencer. After a stacked interrupt take we lower x2 by
// one frame and write the frame's ten doublewords to DTCM in the next ten
// cycles, each behind its own base and PMP check. A stacked mret waits in WB
// while we read the frame back in the same order, one doubleword a cycle. We
// send fetch to the saved mepc once DW0 is in, restore the registers through
// both write ports and hand mepc, the status word and fcsr to the CSR file at
// the commit.
module ams_stack
  import ams_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // The frame check cycle is left out of this freeze, because the
    // sequencer makes the last frame write in it.
    input logic freeze_i,

    // Stacked take
    input logic                                   take_i,
    input stack_before_t                          before_i,
    input logic          [         3:0]           saved_level_i,
    input logic                                   vector_fault_i,
    input logic                                   mstatus_mpie_i,
    input priv_e                                  mstatus_mpp_i,
    input logic          [        31:0]           mepc_i,
    input logic          [        31:0]           mscratch_i,
    input logic          [         7:0]           fcsr_i,
    input logic          [NUM_REGS-1:1][XLEN-1:0] regs_i,

    // Stacked mret
    input logic mret_start_i,
    input logic chain_i,

    // PMP registers
    input logic [15:0][ 7:0] pmp_cfg_i,
    input logic [15:0][31:0] pmp_addr_i,

    // DTCM data port
    output tcm_req_t                         dtcm_req_o,
    input  logic            [TCM_WORD_W-1:0] dtcm_rdata_i,
    output tcm_ecc_report_t                  dtcm_ecc_o,

    // Register and CSR writes
    output logic [ 1:0]             regfile_we_o,
    output logic [ 1:0][REG_AW-1:0] regfile_waddr_o,
    output logic [ 1:0][  XLEN-1:0] regfile_wdata_o,
    output logic                    mscratch_we_o,
    output logic [31:0]             mscratch_wdata_o,
    output logic                    fail_o,
    output logic                    fail_pframe_o,

    // Entry status
    output logic        save_o,
    output logic        mem_wait_o,
    output logic        frame_freeze_o,
    output logic        entry_fault_o,
    output logic [31:0] entry_fault_tval_o,

    // Return status
    output logic                  restore_busy_o,
    output logic                  return_redirect_o,
    output logic           [31:0] return_target_o,
    output logic                  commit_o,
    output frame_restore_t        restore_o,
    output logic                  read_fault_o,
    output logic           [31:0] read_fault_tval_o,
    output logic                  read_fault_ecc_o,
    // Return stream privilege
    output logic                  return_priv_valid_o,
    output priv_e                 return_priv_o
);

  typedef enum logic [1:0] {
    STACK_IDLE    = 2'd0,
    STACK_SAVE    = 2'd1,
    STACK_FAULT   = 2'd2,
    STACK_RESTORE = 2'd3
  } stack_state_e;

  localparam logic [31:0] FRAME_SIZE = 32'(FRAME_BYTES);
  localparam logic [31:0] DW_BYTES = 32'(TCM_WORD_BYTES);
  localparam logic [FRAME_INDEX_W-1:0] LAST_INDEX = FRAME_INDEX_W'(FRAME_WORDS - 1);
  localparam logic [FRAME_INDEX_W-1:0] STATUS_INDEX = FRAME_INDEX_W'(FRAME_DW_STATUS);
  localparam logic [FRAME_INDEX_W-1:0] FCSR_INDEX = FRAME_INDEX_W'(FRAME_DW_FCSR);
  localparam logic [14:0] LAST_BASE = 15'(DTCM_BYTES - FRAME_BYTES);

  // Handler loads and stores may issue again from w+9, because their first
  // DTCM request then falls after the frame check cycle.
  localparam logic [FRAME_INDEX_W-1:0] MEM_WAIT_END = FRAME_INDEX_W'(FRAME_WORDS - 2);

  // Read requested last cycle
  typedef struct packed {
    logic                     valid;
    logic                     denied;
    logic [FRAME_INDEX_W-1:0] index;
    logic [TCM_WORD_AW-1:0]   word_addr;
  } read_issue_t;

  // Corrected read data
  typedef struct packed {
    logic                     valid;
    logic                     bad;
    logic                     ecc;
    logic [FRAME_INDEX_W-1:0] index;
    logic [TCM_DATA_W-1:0]    data;
  } read_data_t;

  stack_state_e                      state_q;
  logic                              step_en;
  logic          [FRAME_INDEX_W-1:0] index_q;
  logic          [             31:0] addr_q;
  logic          [             31:0] base_q;
  logic                              stop_q;
  stack_before_t                     before_q;
  logic          [              3:0] saved_before_q;
  logic                              changed_q;
  logic                              from_user_q;
  logic          [             31:0] old_sp_q;
  logic          [             31:0] old_mscratch_q;
  logic                              fault_q;
  logic          [             31:0] fault_tval_q;
  read_issue_t                       issue_q;
  read_data_t                        data_q;
  logic          [   TCM_DATA_W-1:0] status_word_q;
  logic                              status_good_q;

  function automatic logic frame_fits(logic [31:0] base);
    return (base[FRAME_ALIGN_W-1:0] == '0) && in_dtcm(base) && (base[14:0] <= LAST_BASE);
  endfunction

  function automatic priv_e frame_priv(priv_e priv);
    return (priv == PRIV_M) ? PRIV_M : PRIV_U;
  endfunction

  assign step_en = !freeze_i;

  // Frame address of this cycle
  logic        save_first;
  logic        restore_first;
  logic        entry_from_user;
  logic [31:0] entry_sp;
  logic [31:0] entry_base;
  logic [31:0] access_addr;
  logic        access_fits;

  assign save_first = (state_q == STACK_SAVE) && (index_q == STATUS_INDEX);
  assign restore_first = mret_start_i;
  assign entry_from_user = mstatus_mpp_i == PRIV_U;
  assign entry_sp = entry_from_user ? mscratch_i : regs_i[REG_SP];
  assign entry_base = entry_sp - FRAME_SIZE;

  always_comb begin
    access_addr = addr_q;
    access_fits = 1'b1;
    if (save_first) begin
      access_addr = entry_base;
      access_fits = frame_fits(entry_base);
    end else if (restore_first) begin
      access_addr = regs_i[REG_SP];
      access_fits = frame_fits(regs_i[REG_SP]);
    end
  end

  // PMP check of both words
  logic [1:0] pmp_allow;
  logic       access_write;

  assign access_write = state_q == STACK_SAVE;

  for (genvar word = 0; word < 2; word++) begin : gen_pmp
    ams_pmp #(
        .ENTRIES(16)
    ) u_pmp (
        .cfg_i        (pmp_cfg_i),
        .addr_i       (pmp_addr_i),
        .priv_i       (PRIV_M),
        .check_addr_i ({access_addr[31:TCM_BYTE_OFFSET_W], 1'(word), 2'b00}),
        .check_size_i (2'd2),
        .check_exec_i (1'b0),
        .check_read_i (!access_write),
        .check_write_i(access_write),
        .allow_o      (pmp_allow[word])
    );
  end

  // Accesses of this cycle
  logic save_access;
  logic restore_access;
  logic access_allowed;
  logic save_write;
  logic restore_read;
  logic access_denied;

  assign save_access = (state_q == STACK_SAVE) && !stop_q;
  assign restore_access = restore_first ||
      ((state_q == STACK_RESTORE) && !stop_q && (index_q <= LAST_INDEX) && !chain_i);
  assign access_allowed = access_fits && (pmp_allow == 2'b11);
  assign save_write = step_en && save_access && access_allowed;
  assign restore_read = step_en && restore_access && access_allowed;
  assign access_denied = step_en && (save_access || restore_access) && !access_allowed;

  // Status word to save
  frame_status_t                   status;
  logic          [ TCM_WORD_W-1:0] write_word;
  logic          [ TCM_DATA_W-1:0] read_data;
  logic          [TCM_CHECK_W-1:0] read_syndrome;
  logic                            read_corrected;
  logic                            read_uncorrectable;

  always_comb begin
    status        = '0;
    status.pmpp   = before_q.mpp;
    status.pmpie  = before_q.mpie;
    status.pframe = before_q.pframe;
    status.frame  = before_q.frame;
    status.saved  = saved_before_q;
    status.level  = saved_level_i;
    status.mpp    = mstatus_mpp_i;
    status.mpie   = mstatus_mpie_i;
  end

  ams_stack_frame u_frame (
      .index_i             (index_q),
      .regs_i              (regs_i),
      .mepc_i              (mepc_i),
      .status_i            (status),
      .fcsr_i              (fcsr_i),
      .write_word_o        (write_word),
      .read_word_i         (dtcm_rdata_i),
      .read_data_o         (read_data),
      .read_syndrome_o     (read_syndrome),
      .read_corrected_o    (read_corrected),
      .read_uncorrectable_o(read_uncorrectable)
  );

  always_comb begin
    dtcm_req_o = '0;
    if (save_write || restore_read) begin
      dtcm_req_o.req  = 1'b1;
      dtcm_req_o.we   = save_write;
      dtcm_req_o.addr = TCM_WORD_AW'(access_addr[TCM_BYTE_OFFSET_W+:DTCM_WORD_AW]);
    end
    if (save_write) begin
      dtcm_req_o.wdata = write_word;
    end
  end

  // ECC report, as for a load
  logic read_arrives;
  logic read_bad;

  assign read_arrives = issue_q.valid && !issue_q.denied;
  assign read_bad = issue_q.valid && (issue_q.denied || read_uncorrectable);

  always_comb begin
    dtcm_ecc_o               = '0;
    dtcm_ecc_o.valid         = step_en && read_arrives && (read_corrected || read_uncorrectable);
    dtcm_ecc_o.uncorrectable = read_uncorrectable;
    dtcm_ecc_o.addr          = issue_q.word_addr;
    dtcm_ecc_o.syndrome      = read_syndrome;
    dtcm_ecc_o.data          = read_data;
  end

  // Registered read doubleword
  logic restoring;
  logic data_use;
  logic data_fault;
  logic data_regs;
  logic data_status;
  logic data_last;

  assign restoring = (state_q == STACK_RESTORE) && step_en;
  assign data_use = restoring && data_q.valid && !chain_i;
  assign data_fault = data_use && data_q.bad;
  assign data_status = data_use && !data_q.bad && (data_q.index == STATUS_INDEX);
  assign data_last = data_use && !data_q.bad && (data_q.index == FCSR_INDEX);
  assign data_regs = data_use && !data_q.bad && !data_status && !data_last;

  // Entry steps
  logic entry_start;
  logic entry_fail_now;
  logic entry_fault_taken;
  logic save_last;

  assign entry_start = take_i;
  assign save_last = (state_q == STACK_SAVE) && (index_q == LAST_INDEX);
  assign entry_fail_now = (state_q == STACK_SAVE) && vector_fault_i;
  assign entry_fault_taken = (state_q == STACK_FAULT) && step_en;

  // Sequencer state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STACK_IDLE;
      index_q <= '0;
    end else if (entry_start) begin
      state_q <= STACK_SAVE;
      index_q <= STATUS_INDEX;
    end else if (restore_first && step_en) begin
      state_q <= STACK_RESTORE;
      index_q <= STATUS_INDEX + 1'b1;
    end else if (step_en) begin
      unique case (state_q)
        STACK_SAVE: begin
          index_q <= index_q + 1'b1;
          if (save_last) begin
            state_q <= (fault_q || access_denied) ? STACK_FAULT : STACK_IDLE;
          end
        end
        STACK_FAULT: begin
          state_q <= STACK_IDLE;
        end
        STACK_RESTORE: begin
          index_q <= index_q + 1'b1;
          if (chain_i || data_fault || data_last) begin
            state_q <= STACK_IDLE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Next address and frame base
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q <= '0;
      base_q <= '0;
    end else if (step_en && (save_first || restore_first)) begin
      addr_q <= access_addr + DW_BYTES;
      base_q <= access_addr;
    end else if (step_en && (state_q != STACK_IDLE)) begin
      addr_q <= addr_q + DW_BYTES;
    end
  end

  // Stop after a failure. The read already requested when a double error
  // arrives is still made.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= 1'b0;
    end else if (entry_start) begin
      stop_q <= 1'b0;
    end else if (restore_first && step_en) begin
      stop_q <= !access_allowed;
    end else if (access_denied || entry_fail_now || (restoring && read_bad)) begin
      stop_q <= 1'b1;
    end
  end

  // Status fields from before the take
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      before_q       <= '0;
      saved_before_q <= '0;
    end else if (entry_start) begin
      before_q       <= before_i;
      saved_before_q <= saved_level_i;
    end
  end

  // Old x2 and mscratch for a failed frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      changed_q      <= 1'b0;
      from_user_q    <= 1'b0;
      old_sp_q       <= '0;
      old_mscratch_q <= '0;
    end else if (entry_start) begin
      changed_q <= 1'b0;
    end else if (save_first && step_en) begin
      changed_q      <= access_fits;
      from_user_q    <= entry_from_user;
      old_sp_q       <= regs_i[REG_SP];
      old_mscratch_q <= mscratch_i;
    end
  end

  // First frame fault
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q      <= 1'b0;
      fault_tval_q <= '0;
    end else if (entry_start) begin
      fault_q <= 1'b0;
    end else if ((state_q == STACK_SAVE) && access_denied && !fault_q) begin
      fault_q      <= 1'b1;
      fault_tval_q <= access_addr;
    end
  end

  // Reads in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
      data_q  <= '0;
    end else if (step_en) begin
      issue_q.valid     <= restore_access;
      issue_q.denied    <= !access_allowed;
      issue_q.index     <= restore_first ? STATUS_INDEX : index_q;
      issue_q.word_addr <= TCM_WORD_AW'(access_addr[TCM_BYTE_OFFSET_W+:DTCM_WORD_AW]);
      data_q.valid      <= issue_q.valid && (state_q == STACK_RESTORE) && !chain_i;
      data_q.bad        <= read_bad;
      data_q.ecc        <= read_arrives && read_uncorrectable;
      data_q.index      <= issue_q.index;
      data_q.data       <= read_data;
    end
  end

  // DW0 kept until the commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_word_q <= '0;
      status_good_q <= 1'b0;
    end else if (step_en && (state_q == STACK_RESTORE)) begin
      if (issue_q.valid && (issue_q.index == STATUS_INDEX)) begin
        status_word_q <= read_data;
        status_good_q <= !read_bad && !chain_i;
      end else if (chain_i || data_fault || data_last) begin
        status_good_q <= 1'b0;
      end
    end
  end

  frame_status_t        frame_status;
  logic                 frame_to_user;
  logic          [31:0] frame_top;

  assign frame_status  = frame_status_t'(status_word_q[TCM_DATA_W-1:32]);
  assign frame_to_user = frame_priv(frame_status.mpp) == PRIV_U;
  assign frame_top     = base_q + FRAME_SIZE;

  // Register and mscratch writes
  always_comb begin
    regfile_we_o     = '0;
    regfile_waddr_o  = '0;
    regfile_wdata_o  = '0;
    mscratch_we_o    = 1'b0;
    mscratch_wdata_o = old_mscratch_q;
    fail_o           = 1'b0;
    if (save_first && step_en && access_fits) begin
      regfile_we_o[0]    = 1'b1;
      regfile_waddr_o[0] = REG_SP;
      regfile_wdata_o[0] = entry_base;
      mscratch_we_o      = entry_from_user;
      mscratch_wdata_o   = regs_i[REG_SP];
    end
    if ((entry_fail_now && step_en) || entry_fault_taken) begin
      fail_o             = 1'b1;
      regfile_we_o[0]    = changed_q;
      regfile_waddr_o[0] = REG_SP;
      regfile_wdata_o[0] = old_sp_q;
      mscratch_we_o      = changed_q && from_user_q;
    end
    if (data_regs) begin
      regfile_we_o       = 2'b11;
      regfile_waddr_o[0] = FRAME_REG_LOW[data_q.index];
      regfile_waddr_o[1] = FRAME_REG_HIGH[data_q.index];
      regfile_wdata_o[0] = data_q.data[31:0];
      regfile_wdata_o[1] = data_q.data[63:32];
    end
    if (data_last) begin
      regfile_we_o[0]    = 1'b1;
      regfile_waddr_o[0] = REG_SP;
      regfile_wdata_o[0] = frame_to_user ? mscratch_i : frame_top;
      mscratch_we_o      = frame_to_user;
      mscratch_wdata_o   = frame_top;
    end
  end

  assign fail_pframe_o       = before_q.frame;

  // Entry outputs
  assign save_o              = state_q == STACK_SAVE;
  assign frame_freeze_o      = save_last;
  assign mem_wait_o          = save_o && (index_q < MEM_WAIT_END);
  assign entry_fault_o       = state_q == STACK_FAULT;
  assign entry_fault_tval_o  = fault_tval_q;

  // mret outputs
  assign restore_busy_o      = state_q == STACK_RESTORE;
  assign return_redirect_o   = data_status;
  // Clear bit 0 as the mepc CSR does, because a hand-made frame can hold an
  // odd mepc.
  assign return_target_o     = {status_word_q[31:1], 1'b0};
  assign commit_o            = data_last;
  assign restore_o.mepc      = status_word_q[31:0];
  assign restore_o.status    = frame_status;
  assign restore_o.fcsr      = data_q.data[7:0];
  assign read_fault_o        = data_fault;
  assign read_fault_tval_o   = base_q + (32'(data_q.index) << TCM_BYTE_OFFSET_W);
  assign read_fault_ecc_o    = data_q.ecc;
  assign return_priv_valid_o = status_good_q;
  assign return_priv_o       = frame_priv(frame_status.mpp);

endmodule
