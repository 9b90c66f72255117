// Cover points of issue control, and the release of every redirect kind
module ams_issue_cover
  import ams_pkg::*;
  import ams_backend_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          state_en,
    input logic                          issue_allowed,
    input logic                          issue_a,
    input logic                          issue_b,
    input logic                          single_i,
    input fetch_instr_t [1:0]            fetch_instr_i,
    input decoded_t     [1:0]            decoded_i,
    input logic         [1:0]            ready,
    input logic         [1:0]            mem_op,
    input logic         [1:0]            transfer_taken,
    input logic                          pair_conflict,
    input logic                          store_issued_q,
    input logic         [NUM_REGS-1:0][1:0] scoreboard_q,
    input logic                          div_busy_i,
    input logic                          ex_itcm_load_i,
    input logic                          ex_itcm_store_i,
    input logic                          ex_redirect_i,
    input logic                          wb_redirect_i,
    input logic                          irq_entry_i,
    input logic         [1:0]            freeze_q,
    input logic                          frozen_o,
    input logic                          released_o
);
  // Slot B offered behind an issued slot A
  logic b_offered;
  logic raw_rs1;
  logic raw_rs2;
  logic waw;

  assign b_offered = issue_a && !single_i && fetch_instr_i[1].valid;
  assign raw_rs1 = decoded_i[0].rd_en && decoded_i[1].rs1_en && decoded_i[1].rs1 == decoded_i[0].rd;
  assign raw_rs2 = decoded_i[0].rd_en && decoded_i[1].rs2_en && decoded_i[1].rs2 == decoded_i[0].rd;
  assign waw = decoded_i[0].rd_en && decoded_i[1].rd_en && decoded_i[1].rd == decoded_i[0].rd;

  // Scoreboard count that holds a slot back, 0 when it is ready
  function automatic logic [1:0] blocking_count(decoded_t decoded,
                                                logic [NUM_REGS-1:0][1:0] scoreboard);
    logic [1:0] count;
    count = '0;
    if (decoded.rs1_en && scoreboard[decoded.rs1] > count) begin
      count = scoreboard[decoded.rs1];
    end
    if (decoded.rs2_en && scoreboard[decoded.rs2] > count) begin
      count = scoreboard[decoded.rs2];
    end
    return count;
  endfunction

  logic [1:0] a_count;
  logic [1:0] b_count;

  assign a_count = blocking_count(decoded_i[0], scoreboard_q);
  assign b_count = blocking_count(decoded_i[1], scoreboard_q);

  // Release kind of the last anchor and the frozen cycles since
  typedef enum logic [2:0] {
    KIND_NONE,
    KIND_LOOKAHEAD,
    KIND_EX,
    KIND_WB,
    KIND_IRQ
  } release_kind_e;

  release_kind_e kind_q;
  logic    [1:0] frozen_count_q;
  logic          waiting_q;
  logic          anchor;
  release_kind_e anchor_kind;
  logic          release_now;

  always_comb begin
    anchor_kind = KIND_NONE;
    if (wb_redirect_i && irq_entry_i) begin
      anchor_kind = KIND_IRQ;
    end else if (wb_redirect_i) begin
      anchor_kind = KIND_WB;
    end else if (ex_redirect_i) begin
      anchor_kind = KIND_EX;
    end else if ((issue_a && transfer_taken[0] && !fetch_instr_i[0].btic_hit && !issue_b)
        || (issue_b && transfer_taken[1] && !fetch_instr_i[1].btic_hit)) begin
      anchor_kind = KIND_LOOKAHEAD;
    end
  end

  assign anchor      = state_en && anchor_kind != KIND_NONE;
  assign release_now = state_en && waiting_q && released_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q         <= KIND_NONE;
      frozen_count_q <= '0;
      waiting_q      <= 1'b0;
    end else if (anchor) begin
      kind_q         <= anchor_kind;
      frozen_count_q <= '0;
      waiting_q      <= 1'b1;
    end else if (release_now) begin
      waiting_q <= 1'b0;
    end else if (state_en && waiting_q && frozen_o && frozen_count_q != 2'd3) begin
      frozen_count_q <= frozen_count_q + 2'd1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Pairing restrictions holding slot B back
  b_behind_taken_transfer : cover property (b_offered && !issue_b && transfer_taken[0]);
  b_behind_jalr : cover property (b_offered && !issue_b && decoded_i[0].cls == CLASS_JALR);
  b_behind_divide : cover property (b_offered && !issue_b && decoded_i[0].cls == CLASS_DIV);
  b_behind_alone_op : cover property (b_offered && !issue_b && issues_alone(decoded_i[0].cls));
  b_alone_op : cover property (b_offered && !issue_b && issues_alone(decoded_i[1].cls));
  b_two_memory_ops : cover property (b_offered && !issue_b && mem_op[0] && mem_op[1]);
  b_two_muldiv_ops :
  cover property (b_offered && !issue_b && is_muldiv(decoded_i[0].cls) && is_muldiv(decoded_i[1].cls));
  b_two_transfers :
  cover property (b_offered && !issue_b && is_transfer(decoded_i[0].cls)
      && is_transfer(decoded_i[1].cls));
  b_reads_rd_as_rs1 : cover property (b_offered && !issue_b && !pair_conflict && raw_rs1);
  b_reads_rd_as_rs2 : cover property (b_offered && !issue_b && !pair_conflict && raw_rs2);
  b_writes_same_rd : cover property (b_offered && !issue_b && !pair_conflict && waw);

  // Use latencies
  a_stalled_count_2 : cover property (issue_allowed && fetch_instr_i[0].valid && a_count == 2'd2);
  a_stalled_count_1 : cover property (issue_allowed && fetch_instr_i[0].valid && a_count == 2'd1);
  b_stalled_count_2 : cover property (b_offered && !pair_conflict && b_count == 2'd2);
  b_stalled_count_1 : cover property (b_offered && !pair_conflict && b_count == 2'd1);

  // Store rule
  a_held_by_store : cover property (issue_allowed && fetch_instr_i[0].valid && ready[0]
      && mem_op[0] && store_issued_q);
  b_held_by_store : cover property (b_offered && !pair_conflict && ready[1] && mem_op[1]
      && store_issued_q);

  // Freezes
  freeze_itcm_load : cover property (state_en && ex_itcm_load_i);
  freeze_itcm_store : cover property (state_en && ex_itcm_store_i);
  freeze_cancelled_by_wb_redirect : cover property (state_en && wb_redirect_i
      && (freeze_q != '0 || ex_itcm_load_i || ex_itcm_store_i));

  // Divide
  divide_ends_group : cover property (issue_a && decoded_i[0].cls == CLASS_DIV
      && fetch_instr_i[1].valid);
  divide_blocks_issue : cover property (state_en && div_busy_i && fetch_instr_i[0].valid);

  // Release of each redirect kind after 0, 1 and 2 frozen cycles
  lookahead_release_frozen_0 : cover property (release_now && kind_q == KIND_LOOKAHEAD
      && frozen_count_q == 2'd0);
  lookahead_release_frozen_1 : cover property (release_now && kind_q == KIND_LOOKAHEAD
      && frozen_count_q == 2'd1);
  lookahead_release_frozen_2 : cover property (release_now && kind_q == KIND_LOOKAHEAD
      && frozen_count_q == 2'd2);
  ex_release_frozen_0 : cover property (release_now && kind_q == KIND_EX && frozen_count_q == 2'd0);
  ex_release_frozen_1 : cover property (release_now && kind_q == KIND_EX && frozen_count_q == 2'd1);
  ex_release_frozen_2 : cover property (release_now && kind_q == KIND_EX && frozen_count_q == 2'd2);
  wb_release_frozen_0 : cover property (release_now && kind_q == KIND_WB && frozen_count_q == 2'd0);
  wb_release_frozen_1 : cover property (release_now && kind_q == KIND_WB && frozen_count_q == 2'd1);
  wb_release_frozen_2 : cover property (release_now && kind_q == KIND_WB && frozen_count_q == 2'd2);
  irq_release : cover property (release_now && kind_q == KIND_IRQ);
endmodule

bind ams_issue ams_issue_cover u_issue_cover (.*);
