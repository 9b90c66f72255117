// Stacked interrupt entry in the hart, in the form the prover reads: the
// frame's ten doublewords carry the registers and CSRs as the take leaves
// them, in their cycles and at their addresses, and the entry keeps its
// cycles around the frame check
module ams_stack_props
  import ams_pkg::*;
  import ams_stack_frame_pkg::*;
#(
    parameter int unsigned PMP_ENTRIES  = STACK_PMP_ENTRIES,
    // Off where only the induction helpers and the entry cycles are wanted
    parameter bit          FRAME_CHECKS = 1'b1
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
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

  logic started;

  ams_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o(started)
  );

  always_comb begin
    if (started) assume (rst_ni);
  end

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

  // Frame writes: exactly the due ones, each the right word at its address
  always_comb begin
    if (FRAME_CHECKS && started && rst_ni && write_due) begin
      frame_write_when_due : assert (dtcm_req_i.req == write_expected);
      frame_write_is_store : assert (!dtcm_req_i.req || dtcm_req_i.we);
      frame_write_address : assert (!dtcm_req_i.req || dtcm_req_i.addr == write_addr);
      frame_write_data : assert (!dtcm_req_i.req || dtcm_req_i.wdata == write_word);
    end
  end

  // The frame's registers hold still. In the cycle after the take only x2 is
  // written, with the base, and up to the frame check nothing but x2.
  always_comb begin
    if (FRAME_CHECKS && started && rst_ni && age[0]) begin
      x2_takes_base :
      assert (regfile_we_i == {1'b0, x2_write}
                              && (!x2_write || (regfile_waddr_i[0] == REG_AW'(2)
                                                && regfile_wdata_i[0] == base_first)));
    end
  end

  for (genvar port = 0; port < 2; port++) begin : gen_port
    always_comb begin
      if (FRAME_CHECKS && started && rst_ni && (|age[FRAME_CHECK:1]) && regfile_we_i[port]) begin
        only_x2_written : assert (regfile_waddr_i[port] == REG_AW'(2));
      end
    end
  end

  // Frame bits and stack pointer after the take
  always_comb begin
    if (FRAME_CHECKS && started && rst_ni && age[0]) begin
      take_sets_frame : assert (stack_frame_i && !stack_pframe_i);
    end
    if (FRAME_CHECKS && started && rst_ni && age[1] && good) begin
      x2_holds_base : assert (regs_i[2] == base);
      mscratch_takes_x2 : assert (mscratch_i == (from_user ? x2_before : mscratch_before));
    end
  end

  // Vector fault in the third cycle: x2 and mscratch back, frame bits as for
  // a plain trap
  always_comb begin
    if (FRAME_CHECKS && started && rst_ni && vector_restore) begin
      vector_fault_restores_x2 : assert (regs_i[2] == x2_before);
      vector_fault_restores_mscratch : assert (mscratch_i == mscratch_before);
      vector_fault_frame_bits : assert (!stack_frame_i && stack_pframe_i == frame_before);
    end
  end

  // Frame fault, seen in the cycle after it is taken
  always_comb begin
    if (FRAME_CHECKS && started && rst_ni && fault_taken) begin
      frame_fault_cause : assert (!mcause_int_i && mcause_code_i == 5'd7);
      frame_fault_tval : assert (mtval_i == fault_tval);
      frame_fault_restores_x2 : assert (regs_i[2] == x2_before);
      frame_fault_restores_mscratch : assert (mscratch_i == mscratch_before);
      frame_fault_frame_bits : assert (!stack_frame_i && stack_pframe_i == frame_before);
    end
  end

  // Entry cycles around the frame: slots held from the take to the frame
  // check, nothing committed before it, no memory access issued in the
  // handler's first two cycles, and no issue in the frame check
  logic issue_mem;

  assign issue_mem = (issue_cnt_i != 2'd0 && issue_mem_i[0])
                   || (issue_cnt_i == 2'd2 && issue_mem_i[1]);

  always_comb begin
    if (started && rst_ni) begin
      if (stack_take || (|age)) begin
        stacked_slots_held : assert (slot_hold_i && !freeze_i);
      end
      if (|age) begin
        nothing_commits_before_frame_check : assert (commit_i == 2'b00);
        no_entry_during_frame : assert (!take_i && !chain_take_i);
      end
      if (age[HANDLER_ISSUE] || age[HANDLER_ISSUE+1]) begin
        no_memory_issue_in_handler_start : assert (!issue_mem);
      end
      if (age[FRAME_CHECK]) begin
        frame_check_frozen : assert (issue_cnt_i == 2'd0);
      end
    end
  end

  // Handler issue after every take and chain. It issues in w + 7, except
  // that after a stacked take a first load or store waits for the frame and
  // issues in w + 9.
  localparam int unsigned ENTRY_CYCLES = 7;

  logic [ENTRY_CYCLES:1] entry_age_q;
  logic [           1:0] memory_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_age_q   <= '0;
      memory_wait_q <= '0;
    end else begin
      entry_age_q   <= {entry_age_q[ENTRY_CYCLES-1:1], take_i || chain_take_i};
      memory_wait_q <= {memory_wait_q[0], age[HANDLER_ISSUE] && issue_cnt_i == 2'd0};
    end
  end

  always_comb begin
    if (started && rst_ni && entry_age_q[ENTRY_CYCLES]) begin
      handler_issues_in_seventh_cycle :
      assert (slot_hold_i && !freeze_i
              && (issue_cnt_i != 2'd0 || (age[HANDLER_ISSUE] && slot_a_memory_i)));
    end
    if (started && rst_ni && age[HANDLER_ISSUE+2] && memory_wait_q[1]) begin
      memory_handler_issues_in_ninth_cycle : assert (issue_cnt_i != 2'd0);
    end
  end

  // The sequencer writes a frame exactly in the ten cycles after a stacked
  // take, and its index names the doubleword due
  always_comb begin
    if (started && rst_ni) begin
      sequencer_saves_in_window : assert (seq_save_i == (|age));
    end
  end

  // The take empties the pipeline, and the handler's first issue in w + 7
  // reaches EX, MEM and WB in the frame's last three cycles
  always_comb begin
    if (started && rst_ni && (|age[HANDLER_ISSUE:0])) begin
      save_ex_empty : assert (ex_valid_i == 2'b00);
    end
    if (started && rst_ni && (|age[HANDLER_ISSUE+1:0])) begin
      save_mem_empty : assert (mem_valid_i == 2'b00);
    end
    if (started && rst_ni && (|age[HANDLER_ISSUE+2:0])) begin
      save_wb_empty : assert (wb_valid_i == 2'b00 && !periph_stall_i);
    end
  end

  for (genvar dword = 0; dword < STACK_DWORDS; dword++) begin : gen_index
    always_comb begin
      if (started && rst_ni && age[dword]) begin
        sequencer_index_follows : assert (seq_index_i == 4'(dword));
      end
    end
  end

  // While the sequencer reads a frame, its mret waits alone in WB with the
  // frame bit set, and the divider is idle
  // Moving cycles since the first WB cycle of a stacked mret, bit k set k + 1
  // cycles after it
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
    always_comb begin
      if (started && rst_ni && seq_restore_i && seq_index_i == 4'(cycle)) begin
        restore_index_follows : assert (mret_age_q[cycle-1]);
      end
    end
  end

  always_comb begin
    if (started && rst_ni && seq_restore_i) begin
      restore_slots_held : assert (slot_hold_i && !hart_freeze_i);
      restore_holds_mret : assert (wb_mret_i && stack_frame_i);
      restore_pipeline_empty : assert (younger_empty_i);
      restore_not_stalled : assert (!periph_stall_i);
      restore_divider_idle : assert (divider_idle_i);
      restore_index_bound : assert (seq_index_i >= 4'd1 && seq_index_i <= 4'd11);
    end
  end

  // Reads in flight. Going reads have DW i - 1 requested and DW i - 2 in the
  // data register at index i, and stopped ones a refused or bad doubleword on
  // its way, so the reads end by DW9 at index 11.
  logic [3:0] issue_index_due;
  logic [3:0] data_index_due;
  logic       refused_on_way;
  logic       bad_on_way;

  assign issue_index_due = seq_index_i - 4'd1;
  assign data_index_due = seq_index_i - 4'd2;
  assign refused_on_way  = seq_issue_valid_i && seq_issue_denied_i && seq_issue_index_i == issue_index_due;
  assign bad_on_way = seq_data_valid_i && seq_data_bad_i && seq_data_index_i == data_index_due;

  always_comb begin
    if (started && rst_ni && seq_issue_valid_i) begin
      restore_read_in_reads : assert (seq_restore_i);
    end
    if (started && rst_ni && seq_restore_i && !seq_stop_i) begin
      restore_read_issued :
      assert (seq_issue_valid_i == (seq_index_i <= 4'd10)
              && (!seq_issue_valid_i || (!seq_issue_denied_i && seq_issue_index_i == issue_index_due)));
      restore_read_registered :
      assert (seq_index_i < 4'd2
              || (seq_data_valid_i && !seq_data_bad_i && seq_data_index_i == data_index_due));
    end
    if (started && rst_ni && seq_restore_i && seq_stop_i) begin
      restore_stop_has_cause : assert (refused_on_way || bad_on_way);
    end
  end

  // While a frame is written, the sequencer holds the base, the next address,
  // whether it has stopped or failed, and what it saved before the take, and
  // fcsr holds still
  always_comb begin
    if (started && rst_ni && age[0]) begin
      save_keeps_before : assert (seq_before_i == before_held);
    end
  end

  for (genvar dword = 1; dword < STACK_DWORDS; dword++) begin : gen_held
    always_comb begin
      if (started && rst_ni && age[dword]) begin
        save_state_follows :
        assert (seq_base_i == base && seq_addr_i == base + 32'(8 * dword)
                                     && seq_stop_i == (stopped || !good) && seq_fault_pending_i == (denied || !good)
                                     && (good ? (!denied || seq_fault_tval_i == denied_addr) : seq_fault_tval_i == base)
                                     && seq_changed_i == good && seq_from_user_i == from_user
                                     && seq_old_sp_i == x2_before
                                     && seq_old_mscratch_i == mscratch_before
                                     && seq_before_i == before_held && fcsr_i == fcsr_held
                                     && regs_i[2] == x2_now_expected && mscratch_i == mscratch_now_expected);
      end
    end
  end

  // No halt while the sequencer writes or reads a frame or its fault waits
  always_comb begin
    if (started && rst_ni && (seq_save_i || seq_restore_i || seq_fault_i)) begin
      not_halted_in_sequence : assert (!halted_i);
    end
  end

  // A frame fault finds no divide waiting after WB, and no system
  // instruction in the pipeline writes a register
  always_comb begin
    if (started && rst_ni) begin
      system_without_rd : assert (system_without_rd_i);
    end
    if (started && rst_ni && seq_fault_i) begin
      fault_without_waiting_divide : assert (!divide_waiting_i);
    end
  end

  // A frame fault waits in its own state until a moving cycle, with the
  // values it will restore
  always_comb begin
    if (started && rst_ni) begin
      fault_state_follows : assert (seq_fault_i == fault_due);
    end
    if (started && rst_ni && seq_fault_i) begin
      fault_tval_follows : assert (seq_fault_tval_i == fault_tval_due);
      fault_keeps_entry_state :
      assert (seq_from_user_i == from_user && seq_old_sp_i == x2_before
                                        && seq_old_mscratch_i == mscratch_before
                                        && seq_fail_pframe_i == frame_before
                                        && seq_changed_i == good
                                        && regs_i[2] == x2_now_expected && mscratch_i == mscratch_now_expected);
    end
  end

endmodule
