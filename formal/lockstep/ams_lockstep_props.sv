// Lockstep unit against its reference compare, in the form the prover reads
module ams_lockstep_props
  import ams_lockstep_pkg::*;
  import ams_lockstep_ref_pkg::*;
#(
    // 0 holds the self-test request low
    parameter bit SELF_TEST = 1'b1,
    // 0 leaves out the test result rules that follow the walk's position
    // and length
    parameter bit WALK_RESULT = 1'b1,
    // Above 0, one test of exactly this many cycles from the first cycle
    // after the only reset, and no clear
    parameter int unsigned TEST_CYCLES = 0
) (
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

  logic started;

  ams_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o(started)
  );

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

  logic [15:0] test_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_cycle_q <= '0;
    end else if (test_cycle_q != '1) begin
      test_cycle_q <= test_cycle_q + 1'b1;
    end
  end

  always_comb begin
    if (!SELF_TEST) assume (!test_i);
    if (TEST_CYCLES != 0 && started) begin
      assume (rst_ni);
      assume (!clear_i);
      assume (test_i == (test_cycle_q < 16'(TEST_CYCLES)));
    end
  end

  // Delay lines. The checker hart stays in reset until the input line
  // holds values from after the release, so its contents are not checked
  // before then.
  core_in_t main_in_q1;
  core_in_t main_in_q2;
  logic     hart_rst_q1;
  logic     hart_rst_q2;

  always_ff @(posedge clk_i) begin
    main_in_q1 <= main_in_i;
    main_in_q2 <= main_in_q1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hart_rst_q1 <= 1'b0;
      hart_rst_q2 <= 1'b0;
    end else begin
      hart_rst_q1 <= hart_rst_ni;
      hart_rst_q2 <= hart_rst_q1;
    end
  end

  // Last cycle's compare and outputs
  logic [GROUPS-1:0] detected_q;
  logic [GROUPS-1:0] cause_q;
  logic [GROUPS-1:0] held_q;
  logic [GROUPS-1:0] cleared_q;
  logic              error_held_q;
  logic              error_cleared_q;
  logic              test_failed_q;
  logic              test_fail_held_q;
  logic              test_started_q;
  logic [       2:0] released_q;
  logic              tested_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detected_q       <= '0;
      cause_q          <= '0;
      held_q           <= '0;
      cleared_q        <= '0;
      error_held_q     <= 1'b0;
      error_cleared_q  <= 1'b0;
      test_failed_q    <= 1'b0;
      test_fail_held_q <= 1'b0;
      test_started_q   <= 1'b0;
      released_q       <= '0;
      tested_q         <= 1'b0;
    end else begin
      detected_q <= (compare_armed && !compare_test) ? compare_diff : '0;
      cause_q <= (compare_armed ? compare_diff : '0) | {GROUPS{compare_test}};
      held_q <= clear_i ? '0 : groups_o;
      cleared_q <= clear_i ? ~((compare_armed ? compare_diff : '0) |{GROUPS{compare_test}}) : '0;
      error_held_q <= error_o && !clear_i;
      error_cleared_q <= clear_i && !(compare_armed && |compare_diff) && !compare_test;
      test_failed_q <= compare_test && (!(&compare_result) || (!test_i && !compare_walk_done));
      test_fail_held_q <= test_fail_o && !test_start;
      test_started_q <= test_start;
      if (released_q < 3'd4) released_q <= released_q + 1'b1;
      tested_q <= tested_q || compare_test;
    end
  end

  always_comb begin
    if (started) begin
      // Delay lines
      checker_reset_two_late : assert (checker_rst_no == hart_rst_q2);
      checker_inputs_two_late : assert (released_q < 3'd2 || checker_in_o == main_in_q2);

      // A compared difference in cycle t shows in cycle t + 4, outside a test
      groups_four_after_difference : assert ((detected_q & ~groups_o) == '0);
      error_four_after_difference : assert (!(|detected_q) || error_o);

      // Nothing rises without a compared difference or a test compare
      groups_need_cause : assert ((groups_o & ~(held_q | cause_q)) == '0);
      error_needs_cause : assert (!error_o || error_held_q || |cause_q);

      // Sticky until a clear, which loses only to a difference at its edge
      groups_sticky : assert ((held_q & ~groups_o) == '0);
      error_sticky : assert (!error_held_q || error_o);
      groups_cleared : assert ((cleared_q & groups_o) == '0);
      error_cleared : assert (!error_cleared_q || !error_o);

      // Nothing before the first compare after the system reset
      quiet_until_armed : assert (released_q == 3'd4 || tested_q || (!error_o && groups_o == '0));
      released_in_range : assert (released_q <= 3'd4);

      // Self-test result
      test_fail_cleared_at_start : assert (!test_started_q || !test_fail_o);
      test_fail_sticky : assert (!test_fail_held_q || test_fail_o);

      // Every flag exactly as the reference compare predicts
      groups_exact : assert (groups_o == expect_groups);
      error_exact : assert (error_o == expect_error);
    end
  end

  if (WALK_RESULT) begin : gen_walk_result
    always_comb begin
      if (started) begin
        test_fail_set : assert (!test_failed_q || test_fail_o);
        test_fail_needs_cause : assert (!test_fail_o || test_failed_q || test_fail_held_q);
        test_fail_exact : assert (test_fail_o == expect_test_fail);
      end
    end
  end

endmodule
