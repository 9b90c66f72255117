// Fetch queue, budget and port assertions

// The checker looks at a few fields of wide ports
/* verilator lint_off UNUSEDSIGNAL */
module ams_fetch_checker
  import ams_pkg::*;
  import ams_fetch_pkg::*;
#(
    parameter int unsigned FETCH_QUEUE_DEPTH = FETCH_QUEUE_DEPTH_DEFAULT,
    localparam int unsigned QUEUE_SLOTS = FETCH_QUEUE_DEPTH + 1,
    localparam int unsigned COUNT_W = $clog2(QUEUE_SLOTS + 1)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          freeze_i,
    input fetch_redirect_t               redirect_i,
    input itcm_fetch_req_t               itcm_req_o,
    input fetch_instr_t    [        1:0] id_instr_o,
    input logic            [        1:0] id_issue_cnt_i,
    input logic            [COUNT_W-1:0] queue_count,
    input logic            [        1:0] queue_push_cnt,
    input logic            [        1:0] queue_pop_cnt,
    input logic                          if1_active,
    input logic                          if3_hold,
    input fetch_lane_t     [        1:0] if2_lane_q,
    input fetch_lane_t     [        1:0] if3_lane_q,
    input logic                          btic_lookup_valid,
    input logic                          btic_hit,
    input logic                          btic_hit_take,
    input logic                          btic_miss_take,
    input logic                          btic_fill_free,
    input logic                          if1_lookup,
    input logic                          if3_merge,
    input logic                          queue_push_supply,
    input logic            [        1:0] if3_push_done
);

  logic [3:0] slots_valid;
  logic [3:0] in_flight;

  assign slots_valid = 4'(id_instr_o[0].valid) + 4'(id_instr_o[1].valid);
  assign in_flight   = 4'(queue_count) + 4'(if2_lane_q[0].live && !if2_lane_q[0].merge)
                     + 4'(if2_lane_q[1].live) + 4'(if3_lane_q[0].live && !if3_lane_q[0].merge)
                     + 4'(if3_lane_q[1].live);

  // Queue
  queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    freeze_i || redirect_i.valid
    || 4'(queue_count) - 4'(queue_pop_cnt) + 4'(queue_push_cnt)
       - 4'(if3_merge && !queue_push_supply && queue_push_cnt != 2'd0) <= 4'(QUEUE_SLOTS));

  queue_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 4'(queue_pop_cnt) <= 4'(queue_count));

  queue_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 4'(queue_count) <= 4'(QUEUE_SLOTS));

  // In-flight budget
  in_flight_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight <= 4'(QUEUE_SLOTS + 1));

  hold_only_with_empty_if2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    if3_hold |-> !(if2_lane_q[0].read || if2_lane_q[0].live || if2_lane_q[1].read
                   || if2_lane_q[1].live));

  // Slots and issue count
  slot1_needs_slot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    id_instr_o[1].valid |-> id_instr_o[0].valid);

  issue_within_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 4'(id_issue_cnt_i) <= slots_valid);

  no_issue_on_redirect_or_freeze :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (redirect_i.valid || freeze_i) |-> id_issue_cnt_i == 2'd0);

  // BTIC lookup
  one_lookup_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(btic_hit_take && btic_miss_take));

  lookup_needs_empty_if3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    btic_lookup_valid |-> !if3_lane_q[0].live && !if3_lane_q[1].live);

  supply_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_push_supply |-> if3_push_done == 2'b00);

  full_fills_stall_if1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    btic_lookup_valid && !btic_hit && !btic_fill_free |-> !itcm_req_o.req && !btic_miss_take);

  lookup_makes_no_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    if1_lookup && !redirect_i.valid && !btic_hit_take && !btic_miss_take |-> !itcm_req_o.req);

  // Odd stream target. Bit 0 belongs to the first instruction alone, so an odd
  // pc is never offered once ID has taken an instruction of the stream.
  logic issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= 1'b0;
    end else if (!freeze_i) begin
      issued_q <= !redirect_i.valid && (issued_q || id_issue_cnt_i != 2'd0);
    end
  end

  odd_pc_first_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    id_instr_o[0].valid && id_instr_o[0].pc[0] |-> !issued_q);

  odd_lane_faults_unread :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!if2_lane_q[0].odd || (if2_lane_q[0].fault && !if2_lane_q[0].read)) && !if2_lane_q[1].odd);

  odd_pc_faults :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    id_instr_o[0].valid && id_instr_o[0].pc[0] |-> id_instr_o[0].fault
                                                 && !id_instr_o[0].fault_upper);

  odd_pc_slot0_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !id_instr_o[1].pc[0]);

  hit_only_on_transfer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!id_instr_o[0].btic_hit || id_instr_o[0].pred_taken)
    && (!id_instr_o[1].btic_hit || id_instr_o[1].pred_taken));

  // ITCM request
  no_request_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) freeze_i |-> !itcm_req_o.req);

  no_request_before_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !if1_active && !redirect_i.valid |-> !itcm_req_o.req);

  request_names_a_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    itcm_req_o.req == (itcm_req_o.even_en || itcm_req_o.odd_en));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
