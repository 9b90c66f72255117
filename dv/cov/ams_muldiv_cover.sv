// Cover points of the multiplier and the divider

module ams_mul_cover
  import ams_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              en_i,
    input logic              valid_ex_i,
    input muldiv_op_e        op_ex_i,
    input logic       [31:0] a_ex_i,
    input logic       [31:0] b_ex_i,
    input logic              valid_mem_q,
    input logic              valid_wb_q
);
  localparam logic [31:0] MOST_NEGATIVE = 32'h8000_0000;
  localparam logic [31:0] MOST_POSITIVE = 32'h7FFF_FFFF;

  logic taken_ex;

  assign taken_ex = valid_ex_i && en_i;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Operand classes
  a_zero : cover property (taken_ex && a_ex_i == '0);
  a_minus_one : cover property (taken_ex && a_ex_i == '1);
  a_most_negative : cover property (taken_ex && a_ex_i == MOST_NEGATIVE);
  a_most_positive : cover property (taken_ex && a_ex_i == MOST_POSITIVE);
  a_power_of_two : cover property (taken_ex && $onehot(a_ex_i) && a_ex_i != MOST_NEGATIVE);
  b_zero : cover property (taken_ex && b_ex_i == '0);
  b_minus_one : cover property (taken_ex && b_ex_i == '1);
  b_most_negative : cover property (taken_ex && b_ex_i == MOST_NEGATIVE);
  b_most_positive : cover property (taken_ex && b_ex_i == MOST_POSITIVE);
  b_power_of_two : cover property (taken_ex && $onehot(b_ex_i) && b_ex_i != MOST_NEGATIVE);

  // Operations
  op_mul : cover property (taken_ex && op_ex_i == MD_MUL);
  op_mulh : cover property (taken_ex && op_ex_i == MD_MULH);
  op_mulhsu : cover property (taken_ex && op_ex_i == MD_MULHSU);
  op_mulhu : cover property (taken_ex && op_ex_i == MD_MULHU);

  // Enable low in each stage
  enable_low_ex : cover property (valid_ex_i && !en_i);
  enable_low_mem : cover property (valid_mem_q && !en_i);
  enable_low_wb : cover property (valid_wb_q && !en_i);
endmodule

module ams_div_cover
  import ams_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              en_i,
    input logic              start_i,
    input muldiv_op_e        op_i,
    input logic       [31:0] a_i,
    input logic       [31:0] b_i,
    input logic              abort_i,
    input logic              busy_o,
    input logic              done_o,
    input logic              step,
    input logic       [ 3:0] count_q
);
  localparam logic [31:0] MOST_NEGATIVE = 32'h8000_0000;
  localparam logic [31:0] MOST_POSITIVE = 32'h7FFF_FFFF;

  logic started;
  logic signed_op;

  assign started   = start_i && !abort_i && en_i;
  assign signed_op = (op_i == MD_DIV) || (op_i == MD_REM);

  // Iteration of a frozen cycle and of an abort
  logic [3:0] sampled_count;

  covergroup cg_div_iteration_events;
    frozen_iteration: coverpoint sampled_count iff (step && !en_i) {bins count[] = {[0 : 15]};}
    aborted_iteration: coverpoint sampled_count iff (step && abort_i) {bins count[] = {[0 : 15]};}
  endgroup

  cg_div_iteration_events iteration_events = new();

  always @(posedge clk_i) begin
    if (rst_ni && step) begin
      sampled_count = count_q;
      iteration_events.sample();
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Operand classes
  a_zero : cover property (started && a_i == '0);
  a_minus_one : cover property (started && a_i == '1);
  a_most_negative : cover property (started && a_i == MOST_NEGATIVE);
  a_most_positive : cover property (started && a_i == MOST_POSITIVE);
  a_power_of_two : cover property (started && $onehot(a_i) && a_i != MOST_NEGATIVE);
  b_zero : cover property (started && b_i == '0);
  b_minus_one : cover property (started && b_i == '1);
  b_most_negative : cover property (started && b_i == MOST_NEGATIVE);
  b_most_positive : cover property (started && b_i == MOST_POSITIVE);
  b_power_of_two : cover property (started && $onehot(b_i) && b_i != MOST_NEGATIVE);

  // Operations
  op_div : cover property (started && op_i == MD_DIV);
  op_divu : cover property (started && op_i == MD_DIVU);
  op_rem : cover property (started && op_i == MD_REM);
  op_remu : cover property (started && op_i == MD_REMU);
  divide_by_zero : cover property (started && b_i == '0);
  signed_overflow : cover property (started && signed_op && a_i == MOST_NEGATIVE && b_i == '1);

  // Enable low and aborts outside the iterations
  enable_low_start : cover property (start_i && !abort_i && !en_i);
  enable_low_done : cover property (done_o && !en_i);
  abort_at_start : cover property (start_i && abort_i);
  abort_when_done : cover property (done_o && abort_i);
  abort_then_new_divide : cover property ((busy_o && abort_i) ##[1:20] started);

  // Done 17 cycles after the start, none of them frozen
  done_seventeen_after_start : cover property (started ##1 (en_i && !abort_i) [* 16] ##1 done_o);
endmodule

bind ams_mul ams_mul_cover u_mul_cover (.*);
bind ams_div ams_div_cover u_div_cover (.*);
