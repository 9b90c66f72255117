// Stacked mret in the hart: the frame's reads in their cycles and at their
// addresses, the registers and CSRs set from the corrected words, the load
// access fault of a refused or bad doubleword, and the commit and the
// return's issue
module ams_stack_restore_checker
  import ams_pkg::*;
  import ams_stack_frame_pkg::*;
#(
    parameter int unsigned PMP_ENTRIES = STACK_PMP_ENTRIES
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   tcm_ready_i,
    input logic                                   hart_freeze_i,
    // WB
    input logic                                   mret_ready_i,
    input logic                                   chain_i,
    input logic     [           31:0]             mret_pc_i,
    input logic     [            1:0]             commit_i,
    input logic     [            1:0]             issue_cnt_i,
    input logic                                   debug_enter_i,
    input logic                                   ecc_uncorrectable_i,
    // Architectural state
    input logic                                   stack_frame_i,
    input logic                                   stack_pframe_i,
    input logic     [   NUM_REGS-1:1][  XLEN-1:0] regs_i,
    input logic     [           31:0]             mscratch_i,
    input logic     [           31:0]             mepc_i,
    input logic                                   mie_i,
    input logic                                   mpie_i,
    input logic     [            1:0]             mpp_i,
    input logic                                   mprv_i,
    input logic     [            1:0]             priv_i,
    input logic     [            1:0]             debug_priv_i,
    input logic     [            3:0]             level_i,
    input logic     [            3:0]             saved_level_i,
    input logic     [            7:0]             fcsr_i,
    input logic                                   mcause_int_i,
    input logic     [            4:0]             mcause_code_i,
    input logic     [           31:0]             mtval_i,
    input logic     [PMP_ENTRIES-1:0][       7:0] pmp_cfg_i,
    input logic     [PMP_ENTRIES-1:0][      31:0] pmp_addr_i,
    // DTCM and the register file's write ports
    input tcm_req_t                               dtcm_req_i,
    input logic     [ TCM_WORD_W-1:0]             dtcm_rdata_i,
    input logic     [            1:0]             regfile_we_i,
    input logic     [            1:0][REG_AW-1:0] regfile_waddr_i,
    input logic     [            1:0][  XLEN-1:0] regfile_wdata_i,
    // Induction helpers: the sequencer against the reads due
    input logic                                   mret_start_i,
    input logic     [            1:0]             seq_state_i,
    input logic     [            3:0]             seq_index_i,
    input logic     [           31:0]             seq_base_i,
    input logic     [           31:0]             seq_addr_i,
    input logic                                   seq_stop_i,
    input logic                                   seq_issue_valid_i,
    input logic                                   seq_issue_denied_i,
    input logic     [            3:0]             seq_issue_index_i,
    input logic     [TCM_WORD_AW-1:0]             seq_issue_addr_i,
    input logic                                   seq_data_valid_i,
    input logic                                   seq_data_bad_i,
    input logic                                   seq_data_ecc_i,
    input logic     [            3:0]             seq_data_index_i,
    input logic     [ TCM_DATA_W-1:0]             seq_data_i,
    input logic     [ TCM_DATA_W-1:0]             seq_status_word_i,
    input logic                                   seq_status_good_i,
    // and the pipeline around the mret while it reads
    input logic                                   wb_mret_i,
    input logic                                   younger_empty_i,
    input logic                                   slot_hold_i,
    input logic                                   periph_stall_i,
    input logic                                   divider_idle_i,
    input logic                                   divide_waiting_i,
    input logic                                   halted_i,
    input logic                                   vector_busy_i,
    // Interrupt entries and the vector read through fetch
    input logic                                   take_i,
    input logic                                   entry_chain_i,
    input logic                                   vector_done_i,
    input logic                                   redirect_vector_i,
    input logic                                   redirect_valid_i,
    input logic                                   if1_vector_i,
    input logic                                   if2_vector_i,
    input logic                                   if3_vector_i,
    input logic                                   system_without_rd_i,
    // and the issue of the return: slot A could issue but for the hold of
    // the reads, and that hold
    input logic                                   return_ready_i,
    input logic                                   issue_blocked_i,
    // A slave write into ITCM in a slot, which refetches
    input logic                                   slave_write_i,
    // Debug holds issue for a halt or after a single step's instruction
    input logic                                   debug_hold_i
);

  localparam logic [1:0] STATE_RESTORE = 2'd3;
  localparam logic [1:0] MODE_MACHINE = 2'b11;
  localparam int unsigned LAST_READ = STACK_DWORDS - 1;
  localparam int unsigned COMMIT_AGE = 10;

  logic                   start;
  logic                   chain_first;
  logic [   COMMIT_AGE:0] age;
  logic                   window;
  logic                   read_expected;
  logic [TCM_WORD_AW-1:0] read_addr;
  logic                   write_expected;
  logic [            4:0] write_low_reg;
  logic [            4:0] write_high_reg;
  logic [           63:0] write_data;
  logic                   commit_expected;
  logic [           31:0] x2_commit;
  logic                   fault_expected;
  logic [           31:0] fault_tval;
  logic                   chain_in_window;
  logic [           31:0] fault_tval_held;
  logic                   committed;
  logic                   faulted;
  logic                   chained;
  logic                   issue_due;
  logic                   fault_settling;
  logic [           31:0] base;
  logic                   good;
  logic [           31:0] mscratch_held;
  logic [           31:0] mret_pc_held;
  logic [           63:0] dword0;
  logic [           63:0] last_data;
  logic [           31:0] mscratch_commit;
  logic                   stopped;
  logic                   arrive_valid;
  logic                   arrive_refused;
  logic [            3:0] arrive_index;
  logic                   use_valid;
  logic                   use_bad;
  logic                   use_uncorrectable;
  logic [            3:0] use_index;
  logic [           63:0] use_data;
  logic                   dword0_good;

  ams_stack_restore_track #(
      .PMP_ENTRIES(PMP_ENTRIES)
  ) u_track (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .freeze_i           (hart_freeze_i),
      .mret_ready_i       (mret_ready_i),
      .frame_i            (stack_frame_i),
      .chain_i            (chain_i),
      .mret_pc_i          (mret_pc_i),
      .x2_i               (regs_i[2]),
      .mscratch_i         (mscratch_i),
      .pmp_cfg_i          (pmp_cfg_i),
      .pmp_addr_i         (pmp_addr_i),
      .rdata_i            (dtcm_rdata_i),
      .start_o            (start),
      .chain_first_o      (chain_first),
      .age_o              (age),
      .window_o           (window),
      .read_expected_o    (read_expected),
      .read_addr_o        (read_addr),
      .write_expected_o   (write_expected),
      .write_low_reg_o    (write_low_reg),
      .write_high_reg_o   (write_high_reg),
      .write_data_o       (write_data),
      .commit_expected_o  (commit_expected),
      .x2_commit_o        (x2_commit),
      .fault_expected_o   (fault_expected),
      .fault_tval_o       (fault_tval),
      .chain_in_window_o  (chain_in_window),
      .fault_tval_held_o  (fault_tval_held),
      .committed_o        (committed),
      .faulted_o          (faulted),
      .chained_o          (chained),
      .issue_due_o        (issue_due),
      .fault_settling_o   (fault_settling),
      .base_o             (base),
      .good_o             (good),
      .mscratch_o         (mscratch_held),
      .mret_pc_o          (mret_pc_held),
      .dword0_o           (dword0),
      .last_data_o        (last_data),
      .mscratch_commit_o  (mscratch_commit),
      .stopped_o          (stopped),
      .arrive_valid_o     (arrive_valid),
      .arrive_refused_o   (arrive_refused),
      .arrive_index_o     (arrive_index),
      .use_valid_o        (use_valid),
      .use_bad_o          (use_bad),
      .use_uncorrectable_o(use_uncorrectable),
      .use_index_o        (use_index),
      .use_data_o         (use_data),
      .dword0_good_o      (dword0_good)
  );

  // Status word of the frame
  logic [31:0] status;
  logic        frame_to_user;

  assign status        = dword0[63:32];
  assign frame_to_user = status[STATUS_MPP_LSB+:2] != MODE_MACHINE;

  function automatic logic [1:0] frame_mode(logic [1:0] field);
    return (field == MODE_MACHINE) ? MODE_MACHINE : MODE_USER;
  endfunction

  logic write_pair;
  logic write_pair_swapped;

  assign write_pair = regfile_waddr_i[0] == write_low_reg && regfile_wdata_i[0] == write_data[31:0]
                   && regfile_waddr_i[1] == write_high_reg
                   && regfile_wdata_i[1] == write_data[63:32];
  assign write_pair_swapped = regfile_waddr_i[1] == write_low_reg
                           && regfile_wdata_i[1] == write_data[31:0]
                           && regfile_waddr_i[0] == write_high_reg
                           && regfile_wdata_i[0] == write_data[63:32];

  default clocking @(posedge clk_i);
  endclocking
  // The checks stop with a core reset's block, which frees a held slot in
  // the cycle before the hart reset
  default disable iff (!rst_ni || !tcm_ready_i);

  // Reads
  first_read_when_due :
  assert property (start |-> dtcm_req_i.req == read_expected)
  else $error("DW0 of a stacked mret read or missed against the frame rules");

  read_when_due :
  assert property (window |-> dtcm_req_i.req == read_expected)
  else $error("DTCM access made or missed against the reads of a stacked mret");

  read_is_load :
  assert property ((start || window) && dtcm_req_i.req |-> !dtcm_req_i.we)
  else $error("DTCM write during the reads of a stacked mret");

  read_address :
  assert property ((start || window) && dtcm_req_i.req |-> dtcm_req_i.addr == read_addr)
  else $error("frame doubleword read at the wrong address");

  chain_first_reads_nothing :
  assert property (chain_first |-> !dtcm_req_i.req)
  else $error("DTCM access by a stacked mret that chains in its first cycle");

  // Register writes
  restore_registers :
  assert property (write_expected |-> regfile_we_i == 2'b11 && (write_pair || write_pair_swapped))
  else $error("frame registers not written from the corrected doubleword");

  commit_writes_x2 :
  assert property (commit_expected |->
                   (regfile_we_i == 2'b01 && regfile_waddr_i[0] == REG_AW'(2)
                    && regfile_wdata_i[0] == x2_commit)
                   || (regfile_we_i == 2'b10 && regfile_waddr_i[1] == REG_AW'(2)
                       && regfile_wdata_i[1] == x2_commit))
  else $error("x2 not written with the frame's top at the commit of a stacked mret");

  nothing_else_written :
  assert property (window && !write_expected && !commit_expected |-> regfile_we_i == 2'b00)
  else $error("register written outside the frame's restore");

  // CSRs and x2 after the commit
  restore_mepc :
  assert property (committed |-> mepc_i[31:1] == dword0[31:1])
  else $error("mepc differs from the frame's after a stacked mret");

  restore_mie :
  assert property (committed |-> mie_i == status[STATUS_MPIE_BIT])
  else $error("mstatus.MIE differs from the frame's MPIE after a stacked mret");

  restore_mpie :
  assert property (committed |-> mpie_i == status[STATUS_PMPIE_BIT])
  else $error("mstatus.MPIE differs from the frame's PMPIE after a stacked mret");

  restore_mpp :
  assert property (committed |-> mpp_i == frame_mode(status[STATUS_PMPP_LSB+:2]))
  else $error("mstatus.MPP differs from the frame's PMPP after a stacked mret");

  restore_privilege :
  assert property (committed |-> priv_i == frame_mode(status[STATUS_MPP_LSB+:2]))
  else $error("privilege differs from the frame's MPP after a stacked mret");

  restore_mprv :
  assert property (committed && frame_to_user |-> !mprv_i)
  else $error("mstatus.MPRV left set by a stacked mret to U-mode");

  restore_level :
  assert property (committed |-> level_i == status[STATUS_LEVEL_LSB+:4])
  else $error("current level differs from the frame's LEVEL after a stacked mret");

  restore_saved_level :
  assert property (committed |-> saved_level_i == status[STATUS_SAVED_LSB+:4])
  else $error("saved level differs from the frame's SAVED after a stacked mret");

  restore_frame_bits :
  assert property (committed |-> stack_frame_i == status[STATUS_FRAME_BIT]
                   && stack_pframe_i == status[STATUS_PFRAME_BIT])
  else $error("frame bits differ from the frame's after a stacked mret");

  restore_fcsr :
  assert property (committed |-> fcsr_i == last_data[7:0])
  else $error("fcsr differs from DW9 after a stacked mret");

  restore_x2 :
  assert property (committed |-> regs_i[2] == x2_commit)
  else $error("x2 wrong after a stacked mret");

  restore_mscratch :
  assert property (committed |-> mscratch_i == mscratch_commit)
  else $error("mscratch wrong after a stacked mret");

  // Read fault
  read_fault_cause :
  assert property (faulted |-> !mcause_int_i && mcause_code_i == 5'd5)
  else $error("frame read fault not taken as a load access fault");

  read_fault_tval :
  assert property (faulted |-> mtval_i == fault_tval_held)
  else $error("frame read fault with the wrong mtval");

  read_fault_mepc :
  assert property (faulted |-> mepc_i[31:1] == mret_pc_held[31:1])
  else $error("frame read fault with mepc other than the mret's pc");

  read_fault_keeps_x2 :
  assert property (faulted |-> regs_i[2] == base)
  else $error("x2 changed by a frame read fault");

  read_fault_keeps_mscratch :
  assert property (faulted |-> mscratch_i == mscratch_held)
  else $error("mscratch changed by a frame read fault");

  read_fault_frame_bits :
  assert property (faulted |-> !stack_frame_i && stack_pframe_i)
  else $error("frame bits wrong after a frame read fault");

  read_fault_masks_interrupts :
  assert property (faulted |-> !mie_i && priv_i == MODE_MACHINE)
  else $error("frame read fault did not enter M-mode with MIE clear");

  // The top level's flop makes this the pin's pulse in the next cycle
  read_fault_flags_ecc :
  assert property (fault_expected |-> ecc_uncorrectable_i == use_uncorrectable)
  else $error("uncorrectable error flag wrong in the cycle of a frame read fault");

  chain_keeps_x2 :
  assert property (chained |-> regs_i[2] == base)
  else $error("x2 changed by a chain during the reads");

  chain_keeps_mscratch :
  assert property (chained |-> mscratch_i == mscratch_held)
  else $error("mscratch changed by a chain during the reads");

  chain_keeps_frame :
  assert property (chained |-> stack_frame_i)
  else $error("FRAME cleared by a chain during the reads");

  // Cycles
  no_issue_during_reads :
  assert property (window |-> issue_cnt_i == 2'd0)
  else $error("issue during the reads of a stacked mret");

  no_commit_before_last_read :
  assert property (window && !age[COMMIT_AGE] && !chain_i |-> commit_i == 2'b00)
  else $error("commit before the last doubleword of a stacked mret");

  mret_commits_after_last_read :
  assert property (commit_expected |-> commit_i == 2'b01)
  else $error("stacked mret did not commit in m + 11");

  // A slave write into ITCM in an owed slot refetches the return, as it
  // would any instruction, so its issue is checked only without one
  logic refetched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refetched_q <= 1'b0;
    end else if (!issue_due) begin
      refetched_q <= 1'b0;
    end else if (slave_write_i) begin
      refetched_q <= 1'b1;
    end
  end

  return_issues_next :
  assert property (issue_due && !refetched_q && !hart_freeze_i && !debug_enter_i && !debug_hold_i
                   |-> issue_cnt_i != 2'd0)
  else $error("returning instruction did not issue in the moving cycle after the commit");

  return_fetched_by_commit :
  assert property (commit_expected |-> return_ready_i)
  else $error("returning instruction not ready in ID at the commit of a stacked mret");

  return_waits_in_id :
  assert property (issue_due && !refetched_q |-> return_ready_i && !issue_blocked_i)
  else $error("returning instruction not free to issue after the commit of a stacked mret");

  // The vector read of an interrupt entry, as the entry proof has it
  localparam int unsigned VECTOR_CYCLES = 3;

  logic                   entry;
  logic [VECTOR_CYCLES:1] entry_age_q;

  assign entry = take_i || entry_chain_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_age_q <= '0;
    end else begin
      entry_age_q <= {entry_age_q[VECTOR_CYCLES-1:1], entry};
    end
  end

  entry_slots_held :
  assert property (entry |-> !hart_freeze_i && slot_hold_i)
  else $error("interrupt entry frozen or without the slot hold");

  vector_redirect_after_entry :
  assert property (redirect_vector_i == entry_age_q[1])
  else $error("vector redirect not in the cycle after the entry");

  vector_redirect_valid :
  assert property (redirect_vector_i |-> redirect_valid_i)
  else $error("vector redirect without a valid redirect");

  vector_read_granted :
  assert property (!if1_vector_i)
  else $error("vector read waiting in IF1");

  vector_in_if2 :
  assert property (if2_vector_i == entry_age_q[2])
  else $error("vector read not in IF2 in the second cycle after the entry");

  vector_in_if3 :
  assert property (if3_vector_i == entry_age_q[3])
  else $error("vector read not in IF3 in the third cycle after the entry");

  vector_read_in_third_cycle :
  assert property (vector_done_i == entry_age_q[VECTOR_CYCLES])
  else $error("vector read not done in the third cycle after the entry");

  for (genvar k = 1; k <= VECTOR_CYCLES; k++) begin : gen_entry_cycle
    entry_not_frozen :
    assert property (entry_age_q[k] |-> slot_hold_i && !hart_freeze_i)
    else $error("interrupt entry frozen or without the slot hold before its vector read");
  end

  // Induction helpers of the proof. Stacked takes use the sequencer as well
  // in simulation, so its state is compared in the window only.
  sequencer_starts_with_mret :
  assert property (mret_start_i == start)
  else $error("sequencer's read start differs from the first cycle of a stacked mret");

  sequencer_restores_in_window :
  assert property ((seq_state_i == STATE_RESTORE) == window)
  else $error("sequencer reading a frame outside the window of a stacked mret");

  sequencer_base_follows :
  assert property (window |-> seq_base_i == base)
  else $error("sequencer's frame base differs from x2 in the mret's first cycle");

  sequencer_stop_follows :
  assert property (window |-> seq_stop_i == stopped)
  else $error("sequencer's stop flag differs from the frame rules");

  sequencer_issue_follows :
  assert property (seq_issue_valid_i == arrive_valid)
  else $error("sequencer's read in flight differs from the reads due");

  sequencer_data_follows :
  assert property (seq_data_valid_i == use_valid)
  else $error("sequencer's registered doubleword differs from the reads due");

  sequencer_status_follows :
  assert property (seq_status_word_i == dword0 && seq_status_good_i == dword0_good)
  else $error("sequencer's DW0 differs from the corrected word read");

  reads_in_flight_in_window :
  assert property (arrive_valid |-> window)
  else $error("frame read in flight outside the window of a stacked mret");

  data_in_window :
  assert property (use_valid |-> window || fault_settling)
  else $error("frame doubleword registered outside the window of a stacked mret");

  sequencer_issue_fields :
  assert property (arrive_valid |-> seq_issue_denied_i == arrive_refused
                   && seq_issue_index_i == arrive_index
                   && seq_issue_addr_i == TCM_WORD_AW'(12'(base[14:3] + 12'(arrive_index))))
  else $error("sequencer's read in flight has other fields than the read due");

  sequencer_data_fields :
  assert property (use_valid |-> seq_data_bad_i == use_bad && seq_data_ecc_i == use_uncorrectable
                   && seq_data_index_i == use_index && seq_data_i == use_data)
  else $error("sequencer's registered doubleword differs from the corrected word read");

  for (genvar cycle = 1; cycle <= COMMIT_AGE + 1; cycle++) begin : gen_cycle
    sequencer_index_follows :
    assert property (age[cycle-1] |-> seq_index_i == 4'(cycle)
                     && seq_addr_i == base + 32'(8 * cycle))
    else $error("sequencer's index or address differs from the cycle of the stacked mret");

    tracker_read_follows :
    assert property (age[cycle-1] && !stopped |-> arrive_valid == (cycle <= LAST_READ + 1)
                     && (cycle > LAST_READ + 1 || arrive_index == 4'(cycle - 1)))
    else $error("tracker's read in flight differs from the cycle of the stacked mret");

    tracker_data_follows :
    assert property (age[cycle-1] && !stopped |-> cycle == 1
                     || (use_valid && !use_bad && use_index == 4'(cycle - 2)))
    else $error("tracker's doubleword differs from the cycle of the stacked mret");
  end

  tracker_base_checked :
  assert property (window |-> good == base_good(base, DTCM_BASE, DTCM_BYTES) && (good || stopped))
  else $error("tracker's frame base check differs from x2 in the mret's first cycle");

  tracker_stop_has_cause :
  assert property (window && stopped |-> (arrive_valid && arrive_refused) || (use_valid && use_bad))
  else $error("tracker's reads stopped with no refused or bad doubleword on the way");

  reads_hold_mret :
  assert property (window |-> wb_mret_i && (mret_ready_i || fault_expected) && stack_frame_i
                   && priv_i == MODE_MACHINE)
  else $error("stacked mret not waiting in WB during its reads");

  reads_pipeline_empty :
  assert property (window |-> younger_empty_i)
  else $error("instruction behind a stacked mret during its reads");

  reads_slots_held :
  assert property (window |-> slot_hold_i && !hart_freeze_i && !periph_stall_i)
  else $error("slot, freeze or stall during the reads of a stacked mret");

  reads_divider_idle :
  assert property (window |-> divider_idle_i && !divide_waiting_i)
  else $error("divider busy during the reads of a stacked mret");

  reads_not_halted :
  assert property (window |-> !halted_i)
  else $error("hart halted during the reads of a stacked mret");

  reads_without_vector :
  assert property (start || window |-> !vector_busy_i)
  else $error("vector table read under way during the reads of a stacked mret");

  reads_keep_state :
  assert property (window |-> regs_i[2] == base && mscratch_i == mscratch_held
                   && mret_pc_i == mret_pc_held)
  else $error("x2, mscratch or the mret's pc changed during its reads");

  system_without_rd :
  assert property (system_without_rd_i)
  else $error("system instruction in the pipeline with a register write");

  modes_legal :
  assert property ((priv_i == MODE_MACHINE || priv_i == MODE_USER)
                   && (mpp_i == MODE_MACHINE || mpp_i == MODE_USER)
                   && (debug_priv_i == MODE_MACHINE || debug_priv_i == MODE_USER))
  else $error("privilege, mstatus.MPP or dcsr.prv holds a mode other than M or U");

endmodule
