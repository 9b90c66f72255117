// Output delay lines ahead of the compare, and the checker hart's block.
// The main hart's outputs are blocked before they reach this unit, but the
// checker hart's are taken raw into their register, which its own reset
// clears, and the block is applied after it. A gate in front of that register
// would sit at the end of the checker hart's longest output paths. While the
// block is high the compare reads blocked values on the checker side, which
// covers the cycle in which the register's clear lands through an untimed arc.
module ams_lockstep_out_line
  import ams_lockstep_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      checker_rst_ni,
    input  logic      checker_block_i,
    input  core_out_t main_out_i,
    input  core_out_t checker_out_i,
    output core_out_t main_cmp_o,
    output core_out_t checker_cmp_o,
    output logic      armed_o
);

  core_out_t main_out_d1_q;
  core_out_t main_out_d2_q;
  core_out_t main_out_cmp_q;
  core_out_t checker_out_cmp_q;
  logic      checker_block_cmp_q;
  logic      armed_d1_q;
  logic      armed_d2_q;
  logic      armed_cmp_q;

  always_ff @(posedge clk_i) begin
    main_out_d1_q  <= main_out_i;
    main_out_d2_q  <= main_out_d1_q;
    main_out_cmp_q <= main_out_d2_q;
  end

  // Checker side, in the checker hart's reset domain
  always_ff @(posedge clk_i or negedge checker_rst_ni) begin
    if (!checker_rst_ni) begin
      checker_out_cmp_q <= blocked_out();
    end else begin
      checker_out_cmp_q <= checker_out_i;
    end
  end

  // The arm follows the main side's flops from the release of rst_ni, so a
  // compare never looks at a sample taken before the release. Those flops
  // have no reset and may hold anything, X included.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checker_block_cmp_q <= 1'b1;
      armed_d1_q          <= 1'b0;
      armed_d2_q          <= 1'b0;
      armed_cmp_q         <= 1'b0;
    end else begin
      checker_block_cmp_q <= checker_block_i;
      armed_d1_q          <= 1'b1;
      armed_d2_q          <= armed_d1_q;
      armed_cmp_q         <= armed_d2_q;
    end
  end

  assign main_cmp_o    = main_out_cmp_q;
  assign checker_cmp_o = checker_block_cmp_q ? blocked_out() : checker_out_cmp_q;
  assign armed_o       = armed_cmp_q;

endmodule
