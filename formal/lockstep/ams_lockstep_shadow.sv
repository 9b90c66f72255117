// Reference compare of the lockstep unit: pairs each main output with the
// checker side two cycles later and predicts the flags, the error and the
// self-test result
module ams_lockstep_shadow
  import ams_lockstep_pkg::*;
  import ams_lockstep_ref_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   hart_rst_ni,
    input  logic                   hart_block_i,
    input  core_out_t              main_out_i,
    input  core_out_t              checker_out_i,
    input  logic                   clear_i,
    input  logic                   test_i,
    // Pair of this cycle: main output two cycles back, checker side now
    output logic                   pair_armed_o,
    output logic      [GROUPS-1:0] pair_diff_o,
    output logic      [GROUPS-1:0] pair_result_o,
    // Compare of this cycle, made on last cycle's pair
    output logic                   compare_armed_o,
    output logic      [GROUPS-1:0] compare_diff_o,
    output logic      [GROUPS-1:0] compare_result_o,
    output logic                   compare_test_o,
    output logic                   compare_walk_done_o,
    output logic                   test_start_o,
    // Expected outputs of the unit
    output logic      [GROUPS-1:0] groups_o,
    output logic                   error_o,
    output logic                   test_fail_o
);

  // Main side, two cycles back
  core_out_t       main_q1;
  core_out_t       main_q2;
  logic      [1:0] armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_q1 <= '0;
      main_q2 <= '0;
      armed_q <= '0;
    end else begin
      main_q1 <= main_out_i;
      main_q2 <= main_q1;
      armed_q <= {armed_q[0], 1'b1};
    end
  end

  // Checker side. The checker hart's reset and block are the main hart's of
  // two cycles back. Its outputs count as blocked when the block was high
  // then, and also while its reset clears the compare register, which is in
  // this cycle or the next.
  logic      [1:0] hart_rst_q;
  logic      [1:0] hart_block_q;
  logic            checker_blocked;
  core_out_t       checker_side;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hart_rst_q   <= '0;
      hart_block_q <= '1;
    end else begin
      hart_rst_q   <= {hart_rst_q[0], hart_rst_ni};
      hart_block_q <= {hart_block_q[0], hart_block_i};
    end
  end

  assign checker_blocked = hart_block_q[1] || !hart_rst_q[1] || !hart_rst_q[0];
  assign checker_side    = checker_blocked ? blocked_outputs() : checker_out_i;

  // Walk state: position in each group and test compares made so far
  logic                  test_q;
  walk_pos_t             pos_q;
  walk_pos_t             pos_next;
  logic      [POS_W-1:0] count_q;
  logic      [POS_W-1:0] count_next;

  assign test_start_o = test_i && !test_q;

  always_comb begin
    pos_next   = pos_q;
    count_next = count_q;
    if (test_start_o) begin
      pos_next   = '0;
      count_next = '0;
    end else if (test_q) begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        if (pos_q[group] == POS_W'(walk_width(group) - 1)) begin
          pos_next[group] = '0;
        end else begin
          pos_next[group] = pos_q[group] + 1'b1;
        end
      end
      if (count_q != POS_W'(WALK_MAX - 1)) count_next = count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_q  <= 1'b0;
      pos_q   <= '0;
      count_q <= '0;
    end else begin
      test_q  <= test_i;
      pos_q   <= pos_next;
      count_q <= count_next;
    end
  end

  // Pair of this cycle
  core_out_t pair_delta;
  core_out_t pair_inverted;

  assign pair_armed_o  = armed_q[1];
  assign pair_delta    = (main_q2 ^ checker_side) & compared_bits(main_q2);
  assign pair_diff_o   = group_any(pair_delta);
  assign pair_inverted = (pair_armed_o ? pair_delta : '0) ^ (test_i ? walk_bits(pos_next) : '0);
  assign pair_result_o = group_any(pair_inverted);

  // Compare of this cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_armed_o  <= 1'b0;
      compare_diff_o   <= '0;
      compare_result_o <= '0;
    end else begin
      compare_armed_o  <= pair_armed_o;
      compare_diff_o   <= pair_diff_o;
      compare_result_o <= pair_result_o;
    end
  end

  assign compare_test_o      = test_q;
  assign compare_walk_done_o = count_q == POS_W'(WALK_MAX - 1);

  // Expected flags, error and test result
  logic test_failed;

  assign test_failed = compare_test_o
                    && (!(&compare_result_o) || (!test_i && !compare_walk_done_o));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      groups_o    <= '0;
      error_o     <= 1'b0;
      test_fail_o <= 1'b0;
    end else begin
      groups_o <= (clear_i ? '0 : groups_o) | compare_result_o;
      error_o  <= (clear_i ? 1'b0 : error_o) | (|compare_result_o);
      if (test_start_o) begin
        test_fail_o <= 1'b0;
      end else if (test_failed) begin
        test_fail_o <= 1'b1;
      end
    end
  end

endmodule
