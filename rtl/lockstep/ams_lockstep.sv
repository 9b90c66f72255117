// Delayed lockstep unit between the main hart and the checker hart.
// The checker hart gets every input of the main hart two cycles late through
// the input delay line, and its reset and block the same way. The main hart's
// compared outputs pass three flops and the checker hart's one, so both reach
// the compare in step, and a difference in cycle t shows on error_o in t + 4.
module ams_lockstep
  import ams_lockstep_pkg::*;
(
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       hart_rst_ni,
    input  logic                                                       hart_block_i,
    output logic                                                       checker_rst_no,
    input  ams_lockstep_pkg::core_in_t                                 main_in_i,
    output ams_lockstep_pkg::core_in_t                                 checker_in_o,
    input  ams_lockstep_pkg::core_out_t                                main_out_i,
    input  ams_lockstep_pkg::core_out_t                                checker_out_i,
    input  logic                                                       clear_i,
    input  logic                                                       test_i,
    output logic                                                       error_o,
    output logic                        [ams_lockstep_pkg::GROUPS-1:0] groups_o,
    output logic                                                       test_fail_o
);

  logic                       checker_block;
  core_out_t                  main_cmp;
  core_out_t                  checker_cmp;
  logic                       compare_armed;
  logic      [CORE_OUT_W-1:0] test_flip;
  logic      [    GROUPS-1:0] compare_differ;

  ams_lockstep_in_line u_in_line (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hart_rst_ni    (hart_rst_ni),
      .hart_block_i   (hart_block_i),
      .checker_rst_no (checker_rst_no),
      .checker_block_o(checker_block),
      .main_in_i      (main_in_i),
      .checker_in_o   (checker_in_o)
  );

  ams_lockstep_out_line u_out_line (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .checker_rst_ni (checker_rst_no),
      .checker_block_i(checker_block),
      .main_out_i     (main_out_i),
      .checker_out_i  (checker_out_i),
      .main_cmp_o     (main_cmp),
      .checker_cmp_o  (checker_cmp),
      .armed_o        (compare_armed)
  );

  ams_lockstep_compare u_compare (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .main_cmp_i      (main_cmp),
      .checker_cmp_i   (checker_cmp),
      .armed_i         (compare_armed),
      .test_flip_i     (test_flip),
      .clear_i         (clear_i),
      .compare_differ_o(compare_differ),
      .error_o         (error_o),
      .groups_o        (groups_o)
  );

  ams_lockstep_selftest u_selftest (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_i          (test_i),
      .compare_differ_i(compare_differ),
      .test_flip_o     (test_flip),
      .test_fail_o     (test_fail_o)
  );

endmodule
