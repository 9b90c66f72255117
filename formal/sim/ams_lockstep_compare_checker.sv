// Lockstep unit against its reference compare, as concurrent assertions
module ams_lockstep_compare_checker
  import ams_lockstep_pkg::*;
  import ams_lockstep_ref_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   hart_rst_ni,
    input logic                   hart_block_i,
    input logic                   checker_rst_no,
    input core_in_t               main_in_i,
    input core_in_t               checker_in_o,
    input core_out_t              main_out_i,
    input core_out_t              checker_out_i,
    input logic                   clear_i,
    input logic                   test_i,
    input logic                   error_o,
    input logic      [GROUPS-1:0] groups_o,
    input logic                   test_fail_o
);

  localparam int unsigned PROCEDURE_CYCLES = WALK_MAX + 4;

  // Reference compare
  logic              pair_armed;
  logic [GROUPS-1:0] pair_diff;
  logic [GROUPS-1:0] pair_result;
  logic              compare_armed;
  logic [GROUPS-1:0] compare_diff;
  logic [GROUPS-1:0] compare_result;
  logic              compare_test;
  logic              compare_walk_done;
  logic              test_start;
  logic [GROUPS-1:0] expect_groups;
  logic              expect_error;
  logic              expect_test_fail;

  ams_lockstep_shadow u_shadow (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .hart_rst_ni        (hart_rst_ni),
      .hart_block_i       (hart_block_i),
      .main_out_i         (main_out_i),
      .checker_out_i      (checker_out_i),
      .clear_i            (clear_i),
      .test_i             (test_i),
      .pair_armed_o       (pair_armed),
      .pair_diff_o        (pair_diff),
      .pair_result_o      (pair_result),
      .compare_armed_o    (compare_armed),
      .compare_diff_o     (compare_diff),
      .compare_result_o   (compare_result),
      .compare_test_o     (compare_test),
      .compare_walk_done_o(compare_walk_done),
      .test_start_o       (test_start),
      .groups_o           (expect_groups),
      .error_o            (expect_error),
      .test_fail_o        (expect_test_fail)
  );

  // Cycles since the system reset, a test compare since then, and the
  // length of the current test with any group that missed its inversion
  logic [ 2:0] released_q;
  logic        tested_q;
  logic [15:0] test_length_q;
  logic        test_missed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q    <= '0;
      tested_q      <= 1'b0;
      test_length_q <= '0;
      test_missed_q <= 1'b0;
    end else begin
      if (released_q < 3'd4) released_q <= released_q + 1'b1;
      tested_q <= tested_q || compare_test;
      if (!test_i) begin
        test_length_q <= '0;
      end else if (test_length_q != '1) begin
        test_length_q <= test_length_q + 1'b1;
      end
      if (test_start) begin
        test_missed_q <= 1'b0;
      end else if (compare_test && !(&compare_result)) begin
        test_missed_q <= 1'b1;
      end
    end
  end

  logic test_failed;

  assign test_failed = compare_test && (!(&compare_result) || (!test_i && !compare_walk_done));

  // Delay lines
  checker_reset_two_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    checker_rst_no == (released_q >= 3'd2 && $past(
      hart_rst_ni, 2
  )))
  else $error("checker reset is not the hart reset of two cycles before");

  checker_inputs_two_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    released_q >= 3'd2 |-> checker_in_o == $past(
      main_in_i, 2
  ))
  else $error("checker inputs are not the main inputs of two cycles before");

  for (genvar group = 0; group < GROUPS; group++) begin : gen_group
    // Main output at t against checker output at t + 2, flag at t + 4
    group_four_after_difference :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_armed && pair_diff[group] && !test_i |-> ##2 groups_o[group])
    else $error("group %0d not set four cycles after a difference", group);

    group_needs_cause :
    assert property (@(posedge clk_i) disable iff (!rst_ni) groups_o[group] |-> $past(
        groups_o[group] && !clear_i
    ) || $past(
        pair_armed && pair_diff[group], 2
    ) || $past(
        test_i, 2
    ))
    else $error("group %0d set without a difference or a test compare", group);

    group_sticky :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      groups_o[group] && !clear_i |=> groups_o[group])
    else $error("group %0d fell without a clear", group);

    group_cleared :
    assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i && !$past(
        pair_armed && pair_diff[group]
    ) && !$past(
        test_i
    ) |=> !groups_o[group])
    else $error("group %0d survived a clear", group);

    clear_loses_to_difference :
    assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i && $past(
        pair_armed && pair_diff[group] && !test_i
    ) |=> groups_o[group])
    else $error("clear won over a difference of group %0d at its edge", group);
  end

  error_four_after_difference :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pair_armed && |pair_diff && !test_i |-> ##2 error_o)
  else $error("error not set four cycles after a difference");

  error_needs_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_o |-> $past(
      error_o && !clear_i
  ) || $past(
      pair_armed && |pair_diff, 2
  ) || $past(
      test_i, 2
  ))
  else $error("error set without a difference or a test compare");

  error_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_o && !clear_i |=> error_o)
  else $error("error fell without a clear");

  error_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i && !$past(
      pair_armed && |pair_diff
  ) && !$past(
      test_i
  ) |=> !error_o)
  else $error("error survived a clear");

  error_is_any_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_o == |groups_o)
  else $error("error and groups disagree");

  // Nothing before the first compare after the system reset
  quiet_until_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    released_q < 3'd4 && !tested_q |-> !error_o && groups_o == '0)
  else $error("flag raised before the compare started");

  // Self-test
  test_sets_every_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    test_i && &pair_result |-> ##2 error_o && &groups_o)
  else $error("test compare left a group clear");

  test_fail_cleared_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) test_start |=> !test_fail_o)
  else $error("test fail not cleared when the test started");

  test_fail_on_missed_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    test_i && !(&pair_result) |-> ##2 test_fail_o)
  else $error("test compare without a difference in some group did not fail");

  test_fail_on_short_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    compare_test && !test_i && !compare_walk_done |=> test_fail_o)
  else $error("test ended before its walk completed and did not fail");

  test_fail_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    test_fail_o && !test_start |=> test_fail_o)
  else $error("test fail fell without a new test");

  test_fail_needs_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) test_fail_o && !$past(
      test_fail_o
  ) |-> $past(
      test_failed
  ))
  else $error("test fail rose without a failed test compare");

  procedure_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      test_i
  ) && $past(
      test_length_q
  ) >= 16'(PROCEDURE_CYCLES) && !test_missed_q &&
      &compare_result |=> error_o && &groups_o && !test_fail_o)
  else $error("full self-test without a missed group did not pass");

  // Every output exactly as the reference compare predicts
  outputs_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    groups_o == expect_groups && error_o == expect_error && test_fail_o == expect_test_fail)
  else $error("outputs differ from the reference compare");

endmodule
