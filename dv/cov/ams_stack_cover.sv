// Cover points of register stacking: the sequencer
module ams_stack_cover
  import ams_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                step_en,
    input logic                                take_i,
    input logic                                mret_start_i,
    input logic                                chain_i,
    input logic                                vector_fault_i,
    input logic                                save_o,
    input logic                                restore_busy_o,
    input logic                                save_first,
    input logic                                restore_first,
    input logic                                access_fits,
    input logic                                access_denied,
    input logic                                entry_from_user,
    input logic                                entry_fault_o,
    input logic                                read_fault_o,
    input logic                                read_fault_ecc_o,
    input logic                                commit_o,
    input logic            [FRAME_INDEX_W-1:0] index_q,
    input tcm_req_t                            dtcm_req_o,
    input tcm_ecc_report_t                     dtcm_ecc_o
);
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Frame position of each write and read the sequencer makes
  logic [FRAME_INDEX_W-1:0] position;
  logic                     frame_write;
  logic                     frame_read;

  assign position    = restore_first ? '0 : index_q;
  assign frame_write = dtcm_req_o.req && dtcm_req_o.we;
  assign frame_read  = dtcm_req_o.req && !dtcm_req_o.we;

  covergroup cg_stack_frame_position @(posedge clk_i);
    option.per_instance = 0;
    written: coverpoint position iff (rst_ni && frame_write) {
      bins dword[] = {[0 : FRAME_WORDS - 1]};
    }
    read: coverpoint position iff (rst_ni && frame_read) {bins dword[] = {[0 : FRAME_WORDS - 1]};}
  endgroup

  cg_stack_frame_position frame_position = new();

  // Cycle of the mret's reads, counted from its first WB cycle
  logic [3:0] read_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_cycle_q <= '0;
    end else if (mret_start_i && step_en) begin
      read_cycle_q <= 4'd1;
    end else if (restore_busy_o && step_en && read_cycle_q != 4'd15) begin
      read_cycle_q <= read_cycle_q + 1'b1;
    end
  end

  // A chain ends the reads in any of the cycles m + 1 to m + 11. A chain in
  // m itself never starts the reads, so the sequencer does not see it, and
  // the CSR file's chain_keeps_frame covers it.
  covergroup cg_stack_chain_cycle @(posedge clk_i);
    option.per_instance = 0;
    chain_during_reads: coverpoint (mret_start_i ? 4'd0 : read_cycle_q)
        iff (rst_ni && chain_i && (mret_start_i || restore_busy_o)) {
      bins cycle[] = {[1 : 11]};
    }
  endgroup

  cg_stack_chain_cycle chain_cycle = new();

  // Entries from each mode
  entry_from_machine_mode :
  cover property (save_first && step_en && !entry_from_user);
  entry_from_user_mode :
  cover property (save_first && step_en && entry_from_user);
  stacked_mret_commit :
  cover property (commit_o && step_en);

  // Faults of the entry
  entry_bad_base :
  cover property (save_first && step_en && !access_fits);
  entry_write_denied :
  cover property (save_o && access_fits && access_denied);
  entry_vector_fault :
  cover property (save_o && step_en && vector_fault_i);
  entry_frame_fault_taken :
  cover property (entry_fault_o && step_en);

  // Faults of the mret
  mret_bad_base :
  cover property (restore_first && step_en && !access_fits);
  mret_read_denied :
  cover property (restore_busy_o && access_fits && access_denied);
  mret_double_error :
  cover property (read_fault_o && step_en && read_fault_ecc_o);
  mret_corrected_error :
  cover property (dtcm_ecc_o.valid && !dtcm_ecc_o.uncorrectable);
  mret_denied_read_fault_taken :
  cover property (read_fault_o && step_en && !read_fault_ecc_o);
endmodule

bind ams_stack ams_stack_cover u_stack_cover (.*);

// The frame bits in the CSR file, PFRAME in use
module ams_stack_csr_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic mret_take,
    input logic trap_take,
    input logic chain_take,
    input logic stack_take_o,
    input logic stack_restore_i,
    input logic stack_fail_i,
    input logic written_frame,
    input logic mstack_frame_q,
    input logic mstack_pframe_q,
    input logic mstack_en_q
);
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // A trap without a frame inside a stacked handler keeps FRAME in PFRAME
  frame_moved_to_pframe :
  cover property (trap_take && !stack_take_o && written_frame);
  // Its plain mret gives FRAME back from PFRAME
  pframe_restored_by_plain_mret :
  cover property (mret_take && !stack_restore_i && !mstack_frame_q && mstack_pframe_q);
  // A stacked mret that returns into a handler without a frame whose own
  // trap had one, and so restores PFRAME set
  pframe_restored_from_frame :
  cover property (mret_take && stack_restore_i ##1 mstack_pframe_q);
  // A failed frame moves FRAME before the entry into PFRAME
  pframe_from_failed_frame :
  cover property (stack_fail_i ##1 mstack_pframe_q);
  // A stacked mret with the enable cleared since its entry
  stacked_mret_with_enable_clear :
  cover property (mret_take && stack_restore_i && !mstack_en_q);
  // A tail chain that keeps its frame
  chain_keeps_frame :
  cover property (chain_take && mstack_frame_q);
endmodule

bind ams_csr ams_stack_csr_cover u_stack_csr_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .mret_take      (mret_take),
    .trap_take      (trap_take),
    .chain_take     (chain_take),
    .stack_take_o   (stack_take_o),
    .stack_restore_i(stack_restore_i),
    .stack_fail_i   (stack_fail_i),
    .written_frame  (u_stack.written_frame),
    .mstack_frame_q (u_stack.frame_q),
    .mstack_pframe_q(u_stack.pframe_q),
    .mstack_en_q    (u_stack.en_q)
);

// Slots that fall inside a stacked window, by phase, and the owed count
module ams_stack_slot_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       slot_due,
    input logic [1:0] owed_q,
    input logic       hold,
    input logic       stack_take,
    input logic       mret_start,
    input logic       restore_busy,
    input logic       step_en
);
  localparam logic [3:0] TAKE_LAST_PHASE = 4'd10;

  // Phase of the stacked take's window w..w+10 and of the stacked mret's
  // window m..m+11, zero outside
  logic       take_window_q;
  logic [3:0] take_phase_q;
  logic [3:0] mret_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_window_q <= 1'b0;
      take_phase_q  <= '0;
    end else if (stack_take) begin
      take_window_q <= 1'b1;
      take_phase_q  <= 4'd1;
    end else if (take_window_q && take_phase_q == TAKE_LAST_PHASE) begin
      take_window_q <= 1'b0;
      take_phase_q  <= '0;
    end else if (take_window_q && step_en) begin
      take_phase_q <= take_phase_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mret_phase_q <= '0;
    end else if (mret_start && step_en) begin
      mret_phase_q <= 4'd1;
    end else if (restore_busy && step_en && mret_phase_q != 4'd15) begin
      mret_phase_q <= mret_phase_q + 1'b1;
    end else if (!restore_busy) begin
      mret_phase_q <= '0;
    end
  end

  covergroup cg_stack_slot_phase @(posedge clk_i);
    option.per_instance = 0;
    in_stacked_take: coverpoint (stack_take ? 4'd0 : take_phase_q)
        iff (rst_ni && slot_due && (stack_take || take_window_q)) {
      bins phase[] = {[0 : 10]};
    }
    in_stacked_mret: coverpoint (mret_start ? 4'd0 : mret_phase_q)
        iff (rst_ni && slot_due && (mret_start || restore_busy)) {
      bins phase[] = {[0 : 11]};
    }
  endgroup

  cg_stack_slot_phase slot_phase = new();

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); two_slots_owed :
  cover property (owed_q == 2'd2);
  slot_due_while_owed_taken :
  cover property (slot_due && !hold && owed_q != 2'd0);
endmodule

bind ams_top ams_stack_slot_cover u_stack_slot_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .slot_due    (u_slot_counter.slot_due),
    .owed_q      (u_slot_counter.owed_q),
    .hold        (u_slot_counter.hold_i),
    .stack_take  (u_core.u_backend.u_wb_ctrl.u_stack.take_i),
    .mret_start  (u_core.u_backend.u_wb_ctrl.u_stack.mret_start_i),
    .restore_busy(u_core.u_backend.u_wb_ctrl.u_stack.restore_busy_o),
    .step_en     (u_core.u_backend.u_wb_ctrl.u_stack.step_en)
);
