// Lockstep unit with all but the chosen output bits tied low on both sides
// and the input delay line idle, so that the prover keeps only those bits
module ams_lockstep_narrow
  import ams_lockstep_pkg::*;
  import ams_lockstep_ref_pkg::*;
#(
    // 0 ties every output bit low, 1 leaves the narrowed set free
    parameter bit FREE = 1'b0
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   hart_rst_ni,
    input  logic                   hart_block_i,
    input  core_out_t              main_out_i,
    input  core_out_t              checker_out_i,
    input  logic                   clear_i,
    input  logic                   test_i,
    output logic                   checker_rst_no,
    output logic                   error_o,
    output logic      [GROUPS-1:0] groups_o,
    output logic                   test_fail_o
);

  localparam core_out_t FREE_BITS = FREE ? narrow_bits() : '0;

  core_in_t checker_in;

  ams_lockstep u_lockstep (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .hart_rst_ni   (hart_rst_ni),
      .hart_block_i  (hart_block_i),
      .checker_rst_no(checker_rst_no),
      .main_in_i     ('0),
      .checker_in_o  (checker_in),
      .main_out_i    (main_out_i & FREE_BITS),
      .checker_out_i (checker_out_i & FREE_BITS),
      .clear_i       (clear_i),
      .test_i        (test_i),
      .error_o       (error_o),
      .groups_o      (groups_o),
      .test_fail_o   (test_fail_o)
  );

endmodule
