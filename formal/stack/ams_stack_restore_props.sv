// Stacked mret in the hart, in the form the prover reads: the frame's reads
// in their cycles and at their addresses, the registers and CSRs set from the
// corrected words, the load access fault of a refused or bad doubleword, and
// the commit and the return's issue
module ams_stack_restore_props
  import ams_pkg::*;
  import ams_stack_frame_pkg::*;
#(
    parameter int unsigned PMP_ENTRIES = STACK_PMP_ENTRIES
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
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
    input logic                                   seq_fault_i,
    input logic                                   seq_changed_i,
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

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_RESTORE = 2'd3;
  localparam logic [1:0] MODE_MACHINE = 2'b11;
  localparam int unsigned LAST_READ = STACK_DWORDS - 1;
  localparam int unsigned COMMIT_AGE = 10;

  logic started;

  ams_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o(started)
  );

  always_comb begin
    if (started) assume (rst_ni);
  end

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

  // Reads: DW k in m + k at x2 + 8k, and no other DTCM access while the mret
  // reads
  always_comb begin
    if (started && rst_ni && start) begin
      first_read_when_due : assert (dtcm_req_i.req == read_expected);
    end
    if (started && rst_ni && window) begin
      read_when_due : assert (dtcm_req_i.req == read_expected);
    end
    if (started && rst_ni && (start || window) && dtcm_req_i.req) begin
      read_is_load : assert (!dtcm_req_i.we);
      read_address : assert (dtcm_req_i.addr == read_addr);
    end
    if (started && rst_ni && chain_first) begin
      chain_first_reads_nothing : assert (!dtcm_req_i.req);
    end
  end

  // Register writes: the two registers of DW1 to DW8 from the corrected word
  // two cycles after its read, x2 at the commit, and nothing else
  logic write_pair;
  logic write_pair_swapped;

  assign write_pair = regfile_waddr_i[0] == write_low_reg && regfile_wdata_i[0] == write_data[31:0]
                   && regfile_waddr_i[1] == write_high_reg
                   && regfile_wdata_i[1] == write_data[63:32];
  assign write_pair_swapped = regfile_waddr_i[1] == write_low_reg
                           && regfile_wdata_i[1] == write_data[31:0]
                           && regfile_waddr_i[0] == write_high_reg
                           && regfile_wdata_i[0] == write_data[63:32];

  always_comb begin
    if (started && rst_ni && write_expected) begin
      restore_registers : assert (regfile_we_i == 2'b11 && (write_pair || write_pair_swapped));
    end
    if (started && rst_ni && commit_expected) begin
      commit_writes_x2 :
      assert ((regfile_we_i == 2'b01 && regfile_waddr_i[0] == REG_AW'(2)
               && regfile_wdata_i[0] == x2_commit)
              || (regfile_we_i == 2'b10 && regfile_waddr_i[1] == REG_AW'(2)
                  && regfile_wdata_i[1] == x2_commit));
    end
    if (started && rst_ni && window && !write_expected && !commit_expected) begin
      nothing_else_written : assert (regfile_we_i == 2'b00);
    end
  end

  // CSRs and x2 after the commit, from DW0, DW9 and the frame's base
  always_comb begin
    if (started && rst_ni && committed) begin
      restore_mepc : assert (mepc_i[31:1] == dword0[31:1]);
      restore_mie : assert (mie_i == status[STATUS_MPIE_BIT]);
      restore_mpie : assert (mpie_i == status[STATUS_PMPIE_BIT]);
      restore_mpp : assert (mpp_i == frame_mode(status[STATUS_PMPP_LSB+:2]));
      restore_privilege : assert (priv_i == frame_mode(status[STATUS_MPP_LSB+:2]));
      restore_mprv : assert (!frame_to_user || !mprv_i);
      restore_level : assert (level_i == status[STATUS_LEVEL_LSB+:4]);
      restore_saved_level : assert (saved_level_i == status[STATUS_SAVED_LSB+:4]);
      restore_frame_bits :
      assert (stack_frame_i == status[STATUS_FRAME_BIT]
              && stack_pframe_i == status[STATUS_PFRAME_BIT]);
      restore_fcsr : assert (fcsr_i == last_data[7:0]);
      restore_x2 : assert (regs_i[2] == x2_commit);
      restore_mscratch : assert (mscratch_i == mscratch_commit);
    end
  end

  // The hart flags an uncorrectable error in the fault cycle, and the top
  // level's flop makes it the pin's pulse in the next cycle
  always_comb begin
    if (started && rst_ni && fault_expected) begin
      read_fault_flags_ecc : assert (ecc_uncorrectable_i == use_uncorrectable);
    end
  end

  // Read fault: the mret's load access fault with the doubleword's address,
  // x2, mscratch and the frame's registers past it untouched
  always_comb begin
    if (started && rst_ni && faulted) begin
      read_fault_cause : assert (!mcause_int_i && mcause_code_i == 5'd5);
      read_fault_tval : assert (mtval_i == fault_tval_held);
      read_fault_mepc : assert (mepc_i[31:1] == mret_pc_held[31:1]);
      read_fault_keeps_x2 : assert (regs_i[2] == base);
      read_fault_keeps_mscratch : assert (mscratch_i == mscratch_held);
      read_fault_frame_bits : assert (!stack_frame_i && stack_pframe_i);
      read_fault_masks_interrupts : assert (!mie_i && priv_i == MODE_MACHINE);
    end
    if (started && rst_ni && chained) begin
      chain_keeps_x2 : assert (regs_i[2] == base);
      chain_keeps_mscratch : assert (mscratch_i == mscratch_held);
      chain_keeps_frame : assert (stack_frame_i);
    end
  end

  // Cycles: nothing issues during the reads, the mret commits in m + 11 and
  // the returning instruction issues in the next moving cycle, unless the
  // hart halts there
  always_comb begin
    if (started && rst_ni && window) begin
      no_issue_during_reads : assert (issue_cnt_i == 2'd0);
    end
    if (started && rst_ni && window && !age[COMMIT_AGE] && !chain_i) begin
      no_commit_before_last_read : assert (commit_i == 2'b00);
    end
    if (started && rst_ni && commit_expected) begin
      mret_commits_after_last_read : assert (commit_i == 2'b01);
    end
  end

  // The return's issue needs a deeper induction than the rest, so it is
  // proved in a task of its own
`ifndef STACK_RESTORE_NO_RETURN_ISSUE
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

  always_comb begin
    if (started && rst_ni && issue_due && !refetched_q && !hart_freeze_i && !debug_enter_i
        && !debug_hold_i) begin
      return_issues_next : assert (issue_cnt_i != 2'd0);
    end
    if (started && rst_ni && commit_expected) begin
      return_fetched_by_commit : assert (return_ready_i);
    end
    if (started && rst_ni && issue_due && !refetched_q) begin
      return_waits_in_id : assert (return_ready_i && !issue_blocked_i);
    end
  end
`endif

  // The vector read of an interrupt entry, as the entry proof has it. The
  // reads rule out a vector read under way with these alone, so the entry
  // proof's own properties, which need a deeper induction, stay out.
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

  always_comb begin
    if (started && rst_ni) begin
      entry_slots_held : assert (!entry || (!hart_freeze_i && slot_hold_i));
      vector_redirect_after_entry : assert (redirect_vector_i == entry_age_q[1]);
      vector_redirect_valid : assert (!redirect_vector_i || redirect_valid_i);
      vector_read_granted : assert (!if1_vector_i);
      vector_in_if2 : assert (if2_vector_i == entry_age_q[2]);
      vector_in_if3 : assert (if3_vector_i == entry_age_q[3]);
      vector_read_in_third_cycle : assert (vector_done_i == entry_age_q[VECTOR_CYCLES]);
    end
  end

  for (genvar k = 1; k <= VECTOR_CYCLES; k++) begin : gen_entry_cycle
    always_comb begin
      if (started && rst_ni && entry_age_q[k]) begin
        entry_not_frozen : assert (slot_hold_i && !hart_freeze_i);
      end
    end
  end

  // Induction helpers. The sequencer reads exactly in the window, and its
  // index, addresses, stop flag, reads in flight and DW0 follow the reads due.
  always_comb begin
    if (started && rst_ni) begin
      sequencer_starts_with_mret : assert (mret_start_i == start);
      sequencer_restores_in_window : assert (seq_state_i == (window ? STATE_RESTORE : STATE_IDLE));
      sequencer_no_entry_state : assert (!seq_fault_i && !seq_changed_i);
      sequencer_base_follows : assert (seq_base_i == base);
      sequencer_issue_follows : assert (seq_issue_valid_i == arrive_valid);
      sequencer_data_follows : assert (seq_data_valid_i == use_valid);
      sequencer_status_follows :
      assert (seq_status_word_i == dword0 && seq_status_good_i == dword0_good);
    end
    if (started && rst_ni && window) begin
      sequencer_stop_follows : assert (seq_stop_i == stopped);
    end
    if (started && rst_ni && arrive_valid) begin
      reads_in_flight_in_window : assert (window);
    end
    if (started && rst_ni && use_valid) begin
      data_in_window : assert (window || fault_settling);
    end
    if (started && rst_ni && arrive_valid) begin
      sequencer_issue_fields :
      assert (seq_issue_denied_i == arrive_refused && seq_issue_index_i == arrive_index
              && seq_issue_addr_i == TCM_WORD_AW'(12'(base[14:3] + 12'(arrive_index))));
    end
    if (started && rst_ni && use_valid) begin
      sequencer_data_fields :
      assert (seq_data_bad_i == use_bad && seq_data_ecc_i == use_uncorrectable
              && seq_data_index_i == use_index && seq_data_i == use_data);
    end
  end

  for (genvar cycle = 1; cycle <= COMMIT_AGE + 1; cycle++) begin : gen_cycle
    always_comb begin
      if (started && rst_ni && age[cycle-1]) begin
        sequencer_index_follows :
        assert (seq_index_i == 4'(cycle) && seq_addr_i == base + 32'(8 * cycle));
      end
      if (started && rst_ni && age[cycle-1] && !stopped) begin
        tracker_read_follows :
        assert (arrive_valid == (cycle <= LAST_READ + 1)
                && (cycle > LAST_READ + 1 || arrive_index == 4'(cycle - 1)));
        tracker_data_follows :
        assert (cycle == 1 || (use_valid && !use_bad && use_index == 4'(cycle - 2)));
      end
    end
  end

  // Stopped reads have their refused or bad doubleword on the way
  always_comb begin
    if (started && rst_ni && window) begin
      tracker_base_checked :
      assert (good == base_good(base, DTCM_BASE, DTCM_BYTES) && (good || stopped));
    end
    if (started && rst_ni && window && stopped) begin
      tracker_stop_has_cause : assert ((arrive_valid && arrive_refused) || (use_valid && use_bad));
    end
  end

  // While the mret reads, it waits alone in WB in M-mode with FRAME set, and
  // no slot, stall, halt or divide can meet it
  always_comb begin
    if (started && rst_ni && window) begin
      reads_hold_mret :
      assert (wb_mret_i && (mret_ready_i || fault_expected) && stack_frame_i
              && priv_i == MODE_MACHINE);
      reads_pipeline_empty : assert (younger_empty_i);
      reads_slots_held : assert (slot_hold_i && !hart_freeze_i && !periph_stall_i);
      reads_divider_idle : assert (divider_idle_i && !divide_waiting_i);
      reads_not_halted : assert (!halted_i);
      reads_keep_state :
      assert (regs_i[2] == base && mscratch_i == mscratch_held && mret_pc_i == mret_pc_held);
    end
    if (started && rst_ni && (start || window)) begin
      reads_without_vector : assert (!vector_busy_i);
    end
    if (started && rst_ni) begin
      system_without_rd : assert (system_without_rd_i);
      modes_legal :
      assert ((priv_i == MODE_MACHINE || priv_i == MODE_USER)
              && (mpp_i == MODE_MACHINE || mpp_i == MODE_USER)
              && (debug_priv_i == MODE_MACHINE || debug_priv_i == MODE_USER));
    end
  end

endmodule
