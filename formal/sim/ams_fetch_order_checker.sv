// Program order of the instructions offered to ID, against a reference pc
module ams_fetch_order_checker
  import ams_pkg::*;
  import ams_fetch_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  freeze_i,
    input fetch_redirect_t       redirect_i,
    input fetch_instr_t    [1:0] id_instr_o,
    input logic            [1:0] id_issue_cnt_i
);

  // Successor of each slot by its own length and static prediction
  logic              [1:0][31:0] next_pc;
  fetch_prediction_t [1:0]       prediction;

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      prediction[s] = static_prediction(id_instr_o[s].instr);
      if (id_instr_o[s].pred_taken) begin
        next_pc[s] = {id_instr_o[s].pc[31:1], 1'b0} + prediction[s].offset;
      end else begin
        next_pc[s] = {id_instr_o[s].pc[31:1], 1'b0} + (id_instr_o[s].compressed ? 32'd2 : 32'd4);
      end
    end
  end

  // Reference pc. The first instruction of a stream keeps bit 0 of its
  // target, and its successor does not.
  logic        expect_valid_q;
  logic [31:0] expect_pc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q <= 1'b0;
      expect_pc_q    <= '0;
    end else if (!freeze_i) begin
      if (redirect_i.valid) begin
        expect_valid_q <= 1'b1;
        expect_pc_q    <= redirect_i.target;
      end else if (id_issue_cnt_i == 2'd1) begin
        expect_pc_q <= next_pc[0];
      end else if (id_issue_cnt_i == 2'd2) begin
        expect_pc_q <= next_pc[1];
      end
    end
  end

  nothing_before_first_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) id_instr_o[0].valid |-> expect_valid_q);

  slot0_at_reference_pc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    id_instr_o[0].valid |-> id_instr_o[0].pc == expect_pc_q);

  slot1_follows_slot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    id_instr_o[1].valid |-> id_instr_o[1].pc == next_pc[0]);

  no_slot1_after_transfer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    id_instr_o[1].valid |-> !id_instr_o[0].pred_taken);

  for (genvar s = 0; s < 2; s++) begin : gen_slot
    length_matches_encoding :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      id_instr_o[s].valid && !id_instr_o[s].fault
      |-> id_instr_o[s].compressed == (id_instr_o[s].instr[1:0] != 2'b11));

    compressed_upper_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      id_instr_o[s].valid && !id_instr_o[s].fault && id_instr_o[s].compressed
      |-> id_instr_o[s].instr[31:16] == 16'h0000);

    prediction_matches_rule :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      id_instr_o[s].valid && !id_instr_o[s].fault
      |-> id_instr_o[s].pred_taken == prediction[s].taken);
  end

endmodule
