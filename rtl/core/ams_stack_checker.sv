// Register stacking checks
module ams_stack_checker
  import ams_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               hart_freeze_i,
    input logic                               take_i,
    input logic                               save_i,
    input logic                               fault_state_i,
    input logic                               frame_freeze_i,
    input logic                               entry_fault_taken_i,
    input logic                               vector_fault_i,
    input logic                               mret_start_i,
    input logic                               restore_busy_i,
    input logic                               chain_i,
    input logic                               commit_i,
    input logic                               read_fault_i,
    input logic                               slot_hold_i,
    input tcm_req_t                           stack_req_i,
    input tcm_req_t                           lsu_req_i,
    input logic                               periph_valid_i,
    input commit_trace_t                      commit_trace_i,
    input logic          [NUM_REGS-1:1][31:0] regs_i,
    input logic          [        31:0]       mscratch_i
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic stack_write;
  logic stack_read;
  logic commits;

  assign stack_write = stack_req_i.req && stack_req_i.we;
  assign stack_read  = stack_req_i.req && !stack_req_i.we;
  assign commits     = commit_trace_i.lane0.valid || commit_trace_i.lane1.valid;

  // Entry window
  entry_window_is_ten_cycles :
  assert property (take_i |=> save_i [* 10] ##1 !save_i)
  else $error("stacked take without ten frame cycles after it");

  frame_check_cycle_is_last :
  assert property (frame_freeze_i |-> save_i ##1 !save_i)
  else $error("frame check cycle is not the last cycle of the frame");

  frame_check_cycle_once :
  assert property (take_i |-> ##10 frame_freeze_i)
  else $error("frame check cycle not ten cycles after the take");

  frame_writes_only_in_window :
  assert property (stack_write |-> save_i)
  else $error("frame write outside the entry window");

  frame_reads_only_in_mret :
  assert property (stack_read |-> mret_start_i || restore_busy_i)
  else $error("frame read outside a stacked mret");

  // Frame writes
  logic [3:0] writes_q;
  logic       writes_stopped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q         <= '0;
      writes_stopped_q <= 1'b0;
    end else if (take_i) begin
      writes_q         <= '0;
      writes_stopped_q <= 1'b0;
    end else if (save_i) begin
      writes_q         <= writes_q + 4'(stack_write);
      writes_stopped_q <= writes_stopped_q || !stack_write || vector_fault_i;
    end
  end

  frame_writes_consecutive :
  assert property (stack_write && $past(
      stack_write
  ) && $past(
      save_i
  ) |-> stack_req_i.addr == $past(
      stack_req_i.addr
  ) + 1'b1)
  else $error("frame writes not at consecutive doubleword addresses");

  frame_writes_end_for_good :
  assert property (save_i && writes_stopped_q |-> !stack_write)
  else $error("frame write after a missing one or a bad vector table entry");

  // Ten writes or a fault
  logic vector_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vector_seen_q <= 1'b0;
    end else if (take_i) begin
      vector_seen_q <= 1'b0;
    end else if (save_i && vector_fault_i) begin
      vector_seen_q <= 1'b1;
    end
  end

  good_frame_has_ten_writes :
  assert property ($fell(save_i) && !fault_state_i && !vector_seen_q |-> writes_q == 4'd10)
  else $error("frame ended without a fault and without ten writes");

  frame_fault_follows_missing_write :
  assert property ($fell(save_i) && fault_state_i |-> writes_q != 4'd10)
  else $error("frame fault after ten writes");

  // Handler held off during the frame
  no_handler_dtcm_request_in_frame :
  assert property ((save_i || fault_state_i) |-> !lsu_req_i.req)
  else $error("DTCM request of the handler during the frame");

  no_bus_access_in_frame :
  assert property ((save_i || fault_state_i) |-> !periph_valid_i)
  else $error("bus access during the frame");

  no_commit_in_frame :
  assert property ((save_i || entry_fault_taken_i) |-> !commits)
  else $error("commit before the frame's checks are known");

  slots_held_in_frame :
  assert property ((save_i || restore_busy_i || mret_start_i) |-> slot_hold_i && !hart_freeze_i)
  else $error("frame cycle without the slot hold, or frozen");

  // x2 and mscratch after a failed frame
  logic        take_q;
  logic [31:0] entry_sp_q;
  logic [31:0] entry_mscratch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
    end else begin
      take_q <= take_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_sp_q       <= '0;
      entry_mscratch_q <= '0;
    end else if (take_q) begin
      entry_sp_q       <= regs_i[2];
      entry_mscratch_q <= mscratch_i;
    end
  end

  failed_frame_restores_sp :
  assert property ((entry_fault_taken_i || (save_i && vector_fault_i)) |=>
      regs_i[2] == entry_sp_q && mscratch_i == entry_mscratch_q)
  else $error("failed frame left x2 or mscratch changed");

  // Frame reads of a stacked mret
  logic [3:0] reads_q;
  logic       reads_stopped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q         <= '0;
      reads_stopped_q <= 1'b0;
    end else if (mret_start_i) begin
      reads_q         <= 4'(stack_read);
      reads_stopped_q <= !stack_read;
    end else if (restore_busy_i) begin
      reads_q         <= reads_q + 4'(stack_read);
      reads_stopped_q <= reads_stopped_q || (!stack_read && (reads_q != 4'd10));
    end
  end

  frame_reads_consecutive :
  assert property (stack_read && !mret_start_i |-> $past(
      stack_read
  ) && stack_req_i.addr == $past(
      stack_req_i.addr
  ) + 1'b1)
  else $error("frame reads not at consecutive doubleword addresses");

  frame_reads_end_for_good :
  assert property (restore_busy_i && reads_stopped_q |-> !stack_read)
  else $error("frame read after a missing one");

  commit_after_ten_reads :
  assert property (commit_i |-> reads_q == 4'd10 && !chain_i && !read_fault_i)
  else $error("stacked mret committed without all ten reads");

  mret_ends_once :
  assert property (restore_busy_i |-> (commit_i + chain_i + read_fault_i) <= 1)
  else $error("stacked mret ends twice in one cycle");

  // Reads end by m+11. We count their cycles in a flop, because the coverage
  // simulator misjudges a ranged repetition here.
  localparam logic [3:0] READ_CYCLES_MAX = 4'd11;

  logic [3:0] busy_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_cycles_q <= '0;
    end else if (!restore_busy_i) begin
      busy_cycles_q <= '0;
    end else if (busy_cycles_q != '1) begin
      busy_cycles_q <= busy_cycles_q + 1'b1;
    end
  end

  mret_reads_start_at_once :
  assert property (mret_start_i |=> restore_busy_i)
  else $error("stacked mret did not start its reads");

  mret_ends_by_m_plus_11 :
  assert property (busy_cycles_q <= READ_CYCLES_MAX)
  else $error("stacked mret held WB past m+11");

endmodule
