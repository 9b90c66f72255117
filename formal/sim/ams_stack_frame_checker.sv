// Stacked interrupt entry in the hart: the frame's ten doublewords carry the
// registers and CSRs as the take leaves them, in their cycles and at their
// addresses, and the entry keeps its cycles around the frame check
module ams_stack_frame_checker
  import ams_pkg::*;
  import ams_stack_frame_pkg::*;
#(
    parameter int unsigned PMP_ENTRIES = STACK_PMP_ENTRIES
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        tcm_ready_i,
    input logic                                        freeze_i,
    input logic                                        take_i,
    input logic                                        chain_take_i,
    input logic                                        slot_hold_i,
    input logic          [            1:0]             issue_cnt_i,
    input logic          [            1:0]             issue_mem_i,
    input logic          [            1:0]             commit_i,
    // Architectural state
    input logic                                        en_before_i,
    input entry_before_t                               before_i,
    input logic                                        stack_frame_i,
    input logic                                        stack_pframe_i,
    input logic                                        mpie_i,
    input logic          [            1:0]             mpp_i,
    input logic          [           31:0]             mepc_i,
    input logic          [           31:0]             mscratch_i,
    input logic          [            3:0]             saved_level_i,
    input logic          [            7:0]             fcsr_i,
    input logic          [   NUM_REGS-1:1][  XLEN-1:0] regs_i,
    input logic                                        mcause_int_i,
    input logic          [            4:0]             mcause_code_i,
    input logic          [           31:0]             mtval_i,
    input logic          [PMP_ENTRIES-1:0][       7:0] pmp_cfg_i,
    input logic          [PMP_ENTRIES-1:0][      31:0] pmp_addr_i,
    // Writes
    input tcm_req_t                                    dtcm_req_i,
    input logic          [            1:0]             regfile_we_i,
    input logic          [            1:0][REG_AW-1:0] regfile_waddr_i,
    input logic          [            1:0][  XLEN-1:0] regfile_wdata_i,
    input logic                                        vector_fault_i,
    // Induction helpers: the sequencer's window and doubleword index
    input logic                                        seq_save_i,
    input logic          [            3:0]             seq_index_i,
    // and a stacked mret reading its frame
    input logic                                        seq_restore_i,
    input logic                                        wb_mret_i,
    input logic                                        younger_empty_i,
    input logic                                        periph_stall_i,
    input logic                                        divider_idle_i,
    input logic                                        mret_start_i,
    input logic                                        hart_freeze_i,
    // and a frame fault waiting for a moving cycle
    input logic                                        seq_fault_i,
    input logic          [           31:0]             seq_fault_tval_i,
    input logic          [           31:0]             seq_old_sp_i,
    input logic          [           31:0]             seq_old_mscratch_i,
    input logic                                        seq_fail_pframe_i,
    input logic                                        seq_changed_i,
    // and the state a frame keeps while it is written
    input logic          [           31:0]             seq_base_i,
    input logic          [           31:0]             seq_addr_i,
    input logic                                        seq_stop_i,
    input logic                                        seq_fault_pending_i,
    input logic                                        seq_from_user_i,
    input entry_before_t                               seq_before_i,
    // Debug halt, held back by the sequencer
    input logic                                        halted_i,
    // Pipeline facts the induction needs around the sequencer
    input logic                                        divide_waiting_i,
    input logic                                        system_without_rd_i,
    // Reads in flight: requested last cycle, and registered with its data
    input logic                                        seq_issue_valid_i,
    input logic                                        seq_issue_denied_i,
    input logic          [            3:0]             seq_issue_index_i,
    input logic                                        seq_data_valid_i,
    input logic                                        seq_data_bad_i,
    input logic          [            3:0]             seq_data_index_i,
    // Pipeline stages, pipe 1 high
    input logic          [            1:0]             ex_valid_i,
    input logic          [            1:0]             mem_valid_i,
    input logic          [            1:0]             wb_valid_i,
    // Slot A holds a load or store
    input logic                                        slot_a_memory_i
);

  // Age bits of the handler's first issue and of the frame check (w + 10)
  localparam int unsigned HANDLER_ISSUE = 6;
  localparam int unsigned FRAME_CHECK = STACK_DWORDS - 1;

  logic                             stack_take;
  logic          [STACK_DWORDS-1:0] age;
  logic                             write_due;
  logic                             write_expected;
  logic          [ TCM_WORD_AW-1:0] write_addr;
  logic          [  TCM_WORD_W-1:0] write_word;
  logic                             x2_write;
  logic          [            31:0] base_first;
  logic                             good;
  logic          [            31:0] base;
  logic          [            31:0] x2_before;
  logic          [            31:0] mscratch_before;
  logic                             frame_before;
  logic                             from_user;
  logic                             vector_restore;
  logic                             fault_taken;
  logic          [            31:0] fault_tval;
  logic                             fault_due;
  logic          [            31:0] fault_tval_due;
  entry_before_t                    before_held;
  logic                             stopped;
  logic                             denied;
  logic          [            31:0] denied_addr;
  logic          [             7:0] fcsr_held;
  logic                             vector_stop;
  logic          [            31:0] x2_now_expected;
  logic          [            31:0] mscratch_now_expected;

  // x2 and mscratch while a frame is written or its fault waits
  assign x2_now_expected = (good && !vector_stop) ? base : x2_before;
  assign mscratch_now_expected = (good && !vector_stop && from_user) ? x2_before : mscratch_before;

  ams_stack_frame_track #(
      .PMP_ENTRIES(PMP_ENTRIES)
  ) u_track (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .freeze_i         (hart_freeze_i),
      .take_i           (take_i),
      .en_before_i      (en_before_i),
      .before_i         (before_i),
      .mpie_i           (mpie_i),
      .mpp_i            (mpp_i),
      .mepc_i           (mepc_i),
      .mscratch_i       (mscratch_i),
      .saved_level_i    (saved_level_i),
      .fcsr_i           (fcsr_i),
      .regs_i           (regs_i),
      .pmp_cfg_i        (pmp_cfg_i),
      .pmp_addr_i       (pmp_addr_i),
      .vector_fault_i   (vector_fault_i),
      .stack_take_o     (stack_take),
      .age_o            (age),
      .write_due_o      (write_due),
      .write_expected_o (write_expected),
      .write_addr_o     (write_addr),
      .write_word_o     (write_word),
      .x2_write_o       (x2_write),
      .base_first_o     (base_first),
      .good_o           (good),
      .base_o           (base),
      .x2_before_o      (x2_before),
      .mscratch_before_o(mscratch_before),
      .frame_before_o   (frame_before),
      .from_user_o      (from_user),
      .vector_restore_o (vector_restore),
      .fault_taken_o    (fault_taken),
      .fault_tval_o     (fault_tval),
      .fault_due_o      (fault_due),
      .fault_tval_due_o (fault_tval_due),
      .before_o         (before_held),
      .stopped_o        (stopped),
      .denied_o         (denied),
      .denied_addr_o    (denied_addr),
      .fcsr_o           (fcsr_held),
      .vector_stop_o    (vector_stop)
  );

  logic issue_mem;

  assign issue_mem = (issue_cnt_i != 2'd0 && issue_mem_i[0])
                   || (issue_cnt_i == 2'd2 && issue_mem_i[1]);

  default clocking @(posedge clk_i);
  endclocking
  // The checks stop with a core reset's block, which frees a held slot in
  // the cycle before the hart reset
  default disable iff (!rst_ni || !tcm_ready_i);

  // Frame writes: exactly the due ones, each the right word at its address
  frame_write_when_due :
  assert property (write_due |-> dtcm_req_i.req == write_expected)
  else $error("frame write made or missed against the frame rules");

  frame_write_is_store :
  assert property (write_due && dtcm_req_i.req |-> dtcm_req_i.we)
  else $error("DTCM read in a frame write cycle");

  frame_write_address :
  assert property (write_due && dtcm_req_i.req |-> dtcm_req_i.addr == write_addr)
  else $error("frame doubleword written at the wrong address");

  frame_write_data :
  assert property (write_due && dtcm_req_i.req |-> dtcm_req_i.wdata == write_word)
  else $error("frame doubleword differs from the state the take left");

  // The frame's registers hold still
  x2_takes_base :
  assert property (age[0] |-> regfile_we_i == {1'b0, x2_write}
                   && (!x2_write || (regfile_waddr_i[0] == REG_AW'(2)
                                     && regfile_wdata_i[0] == base_first)))
  else $error("register write other than x2 := base in the cycle after a stacked take");

  only_x2_written_port0 :
  assert property ((|age[FRAME_CHECK:1]) && regfile_we_i[0] |-> regfile_waddr_i[0] == REG_AW'(2))
  else $error("register other than x2 written during the frame");

  only_x2_written_port1 :
  assert property ((|age[FRAME_CHECK:1]) && regfile_we_i[1] |-> regfile_waddr_i[1] == REG_AW'(2))
  else $error("register other than x2 written during the frame");

  // Frame bits and stack pointer after the take
  take_sets_frame :
  assert property (age[0] |-> stack_frame_i && !stack_pframe_i)
  else $error("stacked take left FRAME clear or PFRAME set");

  x2_holds_base :
  assert property (age[1] && good |-> regs_i[2] == base)
  else $error("x2 does not hold the frame base");

  mscratch_takes_x2 :
  assert property (age[1] && good |-> mscratch_i == (from_user ? x2_before : mscratch_before))
  else $error("mscratch wrong after a stacked take");

  // Vector fault in the third cycle
  vector_fault_restores_x2 :
  assert property (vector_restore |-> regs_i[2] == x2_before)
  else $error("x2 not restored after a vector fault of a stacked entry");

  vector_fault_restores_mscratch :
  assert property (vector_restore |-> mscratch_i == mscratch_before)
  else $error("mscratch not restored after a vector fault of a stacked entry");

  vector_fault_frame_bits :
  assert property (vector_restore |-> !stack_frame_i && stack_pframe_i == frame_before)
  else $error("frame bits wrong after a vector fault of a stacked entry");

  // Frame fault
  frame_fault_cause :
  assert property (fault_taken |-> !mcause_int_i && mcause_code_i == 5'd7)
  else $error("frame fault not taken as a store access fault");

  frame_fault_tval :
  assert property (fault_taken |-> mtval_i == fault_tval)
  else $error("frame fault with the wrong mtval");

  frame_fault_restores_x2 :
  assert property (fault_taken |-> regs_i[2] == x2_before)
  else $error("x2 not restored by a frame fault");

  frame_fault_restores_mscratch :
  assert property (fault_taken |-> mscratch_i == mscratch_before)
  else $error("mscratch not restored by a frame fault");

  frame_fault_frame_bits :
  assert property (fault_taken |-> !stack_frame_i && stack_pframe_i == frame_before)
  else $error("frame bits wrong after a frame fault");

  // Entry cycles around the frame
  stacked_slots_held :
  assert property (stack_take || (|age) |-> slot_hold_i && !freeze_i)
  else $error("slot frozen or not held inside a stacked take");

  nothing_commits_before_frame_check :
  assert property (|age |-> commit_i == 2'b00)
  else $error("commit before the cycle after the frame check");

  no_entry_during_frame :
  assert property (|age |-> !take_i && !chain_take_i)
  else $error("interrupt entry during a frame");

  no_memory_issue_in_handler_start :
  assert property (age[HANDLER_ISSUE] || age[HANDLER_ISSUE+1] |-> !issue_mem)
  else $error("load or store issued in the handler's first two cycles");

  frame_check_frozen :
  assert property (age[FRAME_CHECK] |-> issue_cnt_i == 2'd0)
  else $error("issue in the frame check cycle");

  // Handler issue in w + 7 after every take and chain, except that after a
  // stacked take a first load or store waits for the frame and issues in w + 9
  handler_issues_in_seventh_cycle :
  assert property (take_i || chain_take_i |-> ##7 slot_hold_i && !freeze_i
                   && (issue_cnt_i != 2'd0 || (age[HANDLER_ISSUE] && slot_a_memory_i)))
  else $error("handler did not issue seven cycles after the interrupt entry");

  memory_handler_issues_in_ninth_cycle :
  assert property (age[HANDLER_ISSUE] && issue_cnt_i == 2'd0 |-> ##2 issue_cnt_i != 2'd0)
  else
    $error("handler's first load or store did not issue in the ninth cycle after a stacked take");

  // Induction helpers of the proof
  sequencer_saves_in_window :
  assert property (seq_save_i == (|age))
  else $error("sequencer writing a frame outside the ten cycles after a stacked take");

  // The take empties the pipeline, and the handler's first issue in w + 7
  // reaches EX, MEM and WB in the frame's last three cycles
  save_ex_empty :
  assert property (|age[HANDLER_ISSUE:0] |-> ex_valid_i == 2'b00)
  else $error("EX holds an instruction before the handler's first issue reaches it");

  save_mem_empty :
  assert property (|age[HANDLER_ISSUE+1:0] |-> mem_valid_i == 2'b00)
  else $error("MEM holds an instruction before the handler's first issue reaches it");

  save_wb_empty :
  assert property (|age[HANDLER_ISSUE+2:0] |-> wb_valid_i == 2'b00 && !periph_stall_i)
  else $error("WB holds an instruction or a peripheral stall before the frame check");

  for (genvar dword = 0; dword < STACK_DWORDS; dword++) begin : gen_index
    sequencer_index_follows :
    assert property (age[dword] |-> seq_index_i == 4'(dword))
    else $error("sequencer index differs from the doubleword due");
  end

  // Moving cycles since the first WB cycle of a stacked mret
  localparam int unsigned READ_CYCLES = 12;

  logic [READ_CYCLES-1:0] mret_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mret_age_q <= '0;
    end else if (!hart_freeze_i) begin
      mret_age_q <= {mret_age_q[READ_CYCLES-2:0], mret_start_i};
    end
  end

  for (genvar cycle = 1; cycle < READ_CYCLES; cycle++) begin : gen_read_cycle
    restore_index_follows :
    assert property (seq_restore_i && seq_index_i == 4'(cycle) |-> mret_age_q[cycle-1])
    else $error("sequencer index differs from the cycle of the stacked mret");
  end

  restore_slots_held :
  assert property (seq_restore_i |-> slot_hold_i && !hart_freeze_i)
  else $error("stacked mret's reads frozen or without the slot hold");

  restore_holds_mret :
  assert property (seq_restore_i |-> wb_mret_i && stack_frame_i)
  else $error("sequencer reading a frame without its mret in WB");

  restore_pipeline_empty :
  assert property (seq_restore_i |-> younger_empty_i)
  else $error("instruction behind a stacked mret during its reads");

  restore_not_stalled :
  assert property (seq_restore_i |-> !periph_stall_i)
  else $error("peripheral stall during the reads of a stacked mret");

  restore_divider_idle :
  assert property (seq_restore_i |-> divider_idle_i)
  else $error("divider busy during the reads of a stacked mret");

  restore_index_bound :
  assert property (seq_restore_i |-> seq_index_i >= 4'd1 && seq_index_i <= 4'd11)
  else $error("sequencer index past the reads of a stacked mret");

  // Reads in flight, DW i - 1 requested and DW i - 2 registered at index i
  logic [3:0] issue_index_due;
  logic [3:0] data_index_due;
  logic       refused_on_way;
  logic       bad_on_way;

  assign issue_index_due = seq_index_i - 4'd1;
  assign data_index_due = seq_index_i - 4'd2;
  assign refused_on_way  = seq_issue_valid_i && seq_issue_denied_i && seq_issue_index_i == issue_index_due;
  assign bad_on_way = seq_data_valid_i && seq_data_bad_i && seq_data_index_i == data_index_due;

  restore_read_in_reads :
  assert property (seq_issue_valid_i |-> seq_restore_i)
  else $error("frame read in flight outside the reads of a stacked mret");

  restore_read_issued :
  assert property (seq_restore_i && !seq_stop_i |-> seq_issue_valid_i == (seq_index_i <= 4'd10)
                   && (!seq_issue_valid_i || (!seq_issue_denied_i && seq_issue_index_i == issue_index_due)))
  else $error("frame read requested out of turn during the reads of a stacked mret");

  restore_read_registered :
  assert property (seq_restore_i && !seq_stop_i |-> seq_index_i < 4'd2
                   || (seq_data_valid_i && !seq_data_bad_i && seq_data_index_i == data_index_due))
  else $error("frame read data missing or out of turn during the reads of a stacked mret");

  restore_stop_has_cause :
  assert property (seq_restore_i && seq_stop_i |-> refused_on_way || bad_on_way)
  else $error("stacked mret's reads stopped with no refused or bad doubleword on the way");

  save_keeps_before :
  assert property (age[0] |-> seq_before_i == before_held)
  else $error("sequencer saved other state before the take than the CSRs held");

  for (genvar dword = 1; dword < STACK_DWORDS; dword++) begin : gen_held
    save_state_follows :
    assert property (age[dword] |-> seq_base_i == base && seq_addr_i == base + 32'(8 * dword)
                     && seq_stop_i == (stopped || !good) && seq_fault_pending_i == (denied || !good)
                     && (good ? (!denied || seq_fault_tval_i == denied_addr) : seq_fault_tval_i == base)
                     && seq_changed_i == good && seq_from_user_i == from_user
                     && seq_old_sp_i == x2_before && seq_old_mscratch_i == mscratch_before
                     && seq_before_i == before_held && fcsr_i == fcsr_held
                     && regs_i[2] == x2_now_expected && mscratch_i == mscratch_now_expected)
    else $error("sequencer state differs from the frame rules while it writes");
  end

  not_halted_in_sequence :
  assert property (seq_save_i || seq_restore_i || seq_fault_i |-> !halted_i)
  else $error("hart halted while the sequencer writes or reads a frame or its fault waits");

  system_without_rd :
  assert property (system_without_rd_i)
  else $error("system instruction in the pipeline with a register write");

  fault_without_waiting_divide :
  assert property (seq_fault_i |-> !divide_waiting_i)
  else $error("divide waiting after WB while a frame fault waits");

  fault_state_follows :
  assert property (seq_fault_i == fault_due)
  else $error("sequencer's frame fault state differs from the frame rules");

  fault_tval_follows :
  assert property (seq_fault_i |-> seq_fault_tval_i == fault_tval_due)
  else $error("frame fault waiting with the wrong mtval");

  fault_keeps_entry_state :
  assert property (seq_fault_i |-> seq_from_user_i == from_user && seq_old_sp_i == x2_before
                   && seq_old_mscratch_i == mscratch_before
                   && seq_fail_pframe_i == frame_before && seq_changed_i == good
                   && regs_i[2] == x2_now_expected && mscratch_i == mscratch_now_expected)
  else $error("frame fault waiting without the state it restores");

endmodule
