// Input delay line, reset and block of the checker hart
module ams_lockstep_in_line
  import ams_lockstep_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     hart_rst_ni,
    input  logic     hart_block_i,
    output logic     checker_rst_no,
    output logic     checker_block_o,
    input  core_in_t main_in_i,
    output core_in_t checker_in_o
);

  core_in_t main_checker_in_d1_q;
  core_in_t main_checker_in_d2_q;
  logic     hart_checker_rst_n_d1_q;
  logic     hart_checker_rst_n_d2_q;
  logic     hart_checker_block_d1_q;
  logic     hart_checker_block_d2_q;

  // Data flops carry no reset. The checker hart is held in reset until the
  // line has refilled, and its reset and block follow the same two flops.
  always_ff @(posedge clk_i) begin
    main_checker_in_d1_q <= main_in_i;
    main_checker_in_d2_q <= main_checker_in_d1_q;
  end

  // rst_ni puts both harts in reset at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hart_checker_rst_n_d1_q <= 1'b0;
      hart_checker_rst_n_d2_q <= 1'b0;
      hart_checker_block_d1_q <= 1'b1;
      hart_checker_block_d2_q <= 1'b1;
    end else begin
      hart_checker_rst_n_d1_q <= hart_rst_ni;
      hart_checker_rst_n_d2_q <= hart_checker_rst_n_d1_q;
      hart_checker_block_d1_q <= hart_block_i;
      hart_checker_block_d2_q <= hart_checker_block_d1_q;
    end
  end

  assign checker_in_o    = main_checker_in_d2_q;
  assign checker_rst_no  = hart_checker_rst_n_d2_q;
  assign checker_block_o = hart_checker_block_d2_q;

endmodule
