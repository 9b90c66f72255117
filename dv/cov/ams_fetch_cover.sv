// Cover points of the fetch path and the BTIC
module ams_fetch_cover
  import ams_pkg::*;
  import ams_fetch_pkg::*;
#(
    parameter  int unsigned FETCH_QUEUE_DEPTH = FETCH_QUEUE_DEPTH_DEFAULT,
    localparam int unsigned QUEUE_SLOTS       = FETCH_QUEUE_DEPTH + 1,
    localparam int unsigned COUNT_W           = $clog2(QUEUE_SLOTS + 1)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  freeze_i,
    input fetch_redirect_t                       redirect_i,
    input itcm_fetch_req_t                       itcm_req_o,
    input logic                                  itcm_gnt_i,
    input fetch_instr_t    [                1:0] id_instr_o,
    input logic            [                1:0] id_issue_cnt_i,
    input logic            [   BTIC_PACKETS-1:0] btic_check_valid_o,
    input logic            [   BTIC_PACKETS-1:0] btic_check_fault_i,
    input logic            [   BTIC_PACKETS-1:0][1:0] btic_check_word_fault_i,
    input logic                                  lookahead_valid,
    input logic                                  if1_active,
    input logic                                  if1_first,
    input fetch_lane_t     [                1:0] if2_lane_q,
    input fetch_lane_t     [                1:0] if3_lane_q,
    input tcm_ecc_report_t [                1:0] if3_report,
    input logic            [        COUNT_W-1:0] queue_count
);
  logic [31:0] redirect_target_q;
  logic        first_after_redirect_q;
  logic        backend_stalled;
  logic        queue_full;
  logic        transfer_taken;

  // Target of the last back end redirect, until its first instruction is offered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redirect_target_q      <= '0;
      first_after_redirect_q <= 1'b0;
    end else if (redirect_i.valid) begin
      redirect_target_q      <= redirect_i.target;
      first_after_redirect_q <= 1'b1;
    end else if (id_instr_o[0].valid) begin
      first_after_redirect_q <= 1'b0;
    end
  end

  assign backend_stalled = id_instr_o[0].valid && id_issue_cnt_i == '0 && !redirect_i.valid;
  assign queue_full = 32'(queue_count) >= FETCH_QUEUE_DEPTH;
  assign transfer_taken = (id_issue_cnt_i != '0 && id_instr_o[0].pred_taken)
      || (id_issue_cnt_i == 2'd2 && id_instr_o[1].pred_taken);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Back end redirects at every halfword offset
  redirect_offset_0 : cover property (redirect_i.valid && redirect_i.target[2:1] == 2'd0);
  redirect_offset_2 : cover property (redirect_i.valid && redirect_i.target[2:1] == 2'd1);
  redirect_offset_4 : cover property (redirect_i.valid && redirect_i.target[2:1] == 2'd2);
  redirect_offset_6 : cover property (redirect_i.valid && redirect_i.target[2:1] == 2'd3);
  redirect_first_instr_spans_packets : cover property (first_after_redirect_q && id_instr_o[0].valid
      && id_instr_o[0].pc == redirect_target_q && redirect_target_q[2:1] == 2'd3
      && !id_instr_o[0].compressed);

  // Predicted-taken transfers by halfword slot
  transfer_at_offset_0 : cover property (id_instr_o[0].valid && id_instr_o[0].pred_taken
      && id_instr_o[0].pc[2:1] == 2'd0);
  transfer_at_offset_2 : cover property (id_instr_o[0].valid && id_instr_o[0].pred_taken
      && id_instr_o[0].pc[2:1] == 2'd1);
  transfer_at_offset_4 : cover property (id_instr_o[0].valid && id_instr_o[0].pred_taken
      && id_instr_o[0].pc[2:1] == 2'd2);
  transfer_at_offset_6 : cover property (id_instr_o[0].valid && id_instr_o[0].pred_taken
      && id_instr_o[0].pc[2:1] == 2'd3);
  transfer_spans_packets : cover property (id_instr_o[0].valid && id_instr_o[0].pred_taken
      && id_instr_o[0].pc[2:1] == 2'd3 && !id_instr_o[0].compressed);

  // Redirects meeting, the full queue
  backend_and_lookahead_redirect : cover property (redirect_i.valid && lookahead_valid);
  queue_full_backend_stalled : cover property (queue_full && backend_stalled);
  transfer_from_full_queue_then_target :
  cover property (queue_full && transfer_taken ##[1:3] id_instr_o[0].valid);

  // Lost grants
  grant_lost_first_read : cover property (itcm_req_o.req && !itcm_gnt_i && if1_first);
  grant_lost_sequential_read : cover property (itcm_req_o.req && !itcm_gnt_i && !if1_first);

  // Errors in packets of the stream and in packets behind a taken transfer
  single_error_live_packet : cover property ((if3_report[0].valid && !if3_report[0].uncorrectable
      && if3_lane_q[0].live) || (if3_report[1].valid && !if3_report[1].uncorrectable
      && if3_lane_q[1].live));
  double_error_live_packet : cover property ((if3_report[0].valid && if3_report[0].uncorrectable
      && if3_lane_q[0].live) || (if3_report[1].valid && if3_report[1].uncorrectable
      && if3_lane_q[1].live));
  single_error_unused_packet : cover property ((if3_report[0].valid
      && !if3_report[0].uncorrectable && !if3_lane_q[0].live) || (if3_report[1].valid
      && !if3_report[1].uncorrectable && !if3_lane_q[1].live));
  double_error_unused_packet : cover property ((if3_report[0].valid
      && if3_report[0].uncorrectable && !if3_lane_q[0].live) || (if3_report[1].valid
      && if3_report[1].uncorrectable && !if3_lane_q[1].live));
  double_error_offered : cover property (id_instr_o[0].valid && id_instr_o[0].fault_ecc);

  // Past the end of ITCM
  fault_upper_half : cover property (id_instr_o[0].valid && id_instr_o[0].fault
      && id_instr_o[0].fault_upper && !id_instr_o[0].fault_ecc);

  // Freeze in every stage
  freeze_if1 : cover property (freeze_i && if1_active);
  freeze_if2 : cover property (freeze_i && (if2_lane_q[0].live || if2_lane_q[1].live));
  freeze_if3 : cover property (freeze_i && (if3_lane_q[0].live || if3_lane_q[1].live));
  freeze_queue : cover property (freeze_i && queue_count != '0);
  freeze_id : cover property (freeze_i && id_instr_o[0].valid);

  // Execute check of every packet a hit supplies, whole or by word
  hit_packet_0_refused : cover property (btic_check_valid_o[0]
      && (btic_check_fault_i[0] || btic_check_word_fault_i[0] != '0));
  hit_packet_1_refused : cover property (btic_check_valid_o[1]
      && (btic_check_fault_i[1] || btic_check_word_fault_i[1] != '0));
  hit_packet_2_refused : cover property (btic_check_valid_o[2]
      && (btic_check_fault_i[2] || btic_check_word_fault_i[2] != '0));
endmodule

module ams_btic_cover
  import ams_pkg::*;
  import ams_fetch_pkg::*;
#(
    parameter int unsigned ENTRIES = BTIC_ENTRIES_DEFAULT
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 lookup_valid_i,
    input logic                 lookup_take_i,
    input logic                 lookup_hit_o,
    input logic                 fill_free_o,
    input btic_supply_t         supply_o,
    input logic                 slave_flush_i,
    input logic                 flush,
    input logic                 discard_now,
    input logic                 csr_we_i,
    input logic                 victim_locked,
    input logic                 victim_round,
    input logic                 miss_has_victim,
    input logic [ENTRIES-1:0]   entry_lock_q,
    input logic [2:0]           fill_count_q
);
  logic hit;
  logic miss;

  assign hit  = lookup_valid_i && lookup_take_i && lookup_hit_o;
  assign miss = lookup_valid_i && lookup_take_i && !lookup_hit_o;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  btic_hit : cover property (hit);
  btic_miss : cover property (miss);
  hit_holds_transfer : cover property (hit && supply_o.transfer);
  miss_takes_locked_entry : cover property (miss && victim_locked);
  miss_skips_locked_entries : cover property (miss && !victim_locked && (|entry_lock_q));
  miss_without_victim : cover property (lookup_valid_i && !lookup_hit_o && !miss_has_victim);
  every_fill_in_use : cover property (lookup_valid_i && !lookup_hit_o && !fill_free_o);
  fills_discarded : cover property (discard_now && fill_count_q != '0);
  flush_by_hart : cover property (flush);
  flush_by_slave_port : cover property (slave_flush_i);
  mbtictag_written : cover property (csr_we_i);
endmodule

bind ams_fetch ams_fetch_cover #(.FETCH_QUEUE_DEPTH(FETCH_QUEUE_DEPTH)) u_fetch_cover (.*);
bind ams_btic ams_btic_cover #(.ENTRIES(ENTRIES)) u_btic_cover (.*);
