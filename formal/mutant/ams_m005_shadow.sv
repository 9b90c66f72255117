// A second divider inside the unmutated back end, fed like the real one but
// aborted by the widened rule of mutant M005. Both must agree in every cycle.
module ams_m005_shadow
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
    input logic              real_busy_i,
    input logic              real_done_i,
    input logic       [31:0] real_result_i,
    input logic       [ 1:0] real_state_i,
    input logic       [ 3:0] real_count_i,
    input logic       [31:0] real_quotient_i,
    input logic       [31:0] real_remainder_i,
    input logic       [31:0] real_divisor_i,
    input logic       [33:0] real_divisor_triple_i,
    input logic       [ 2:0] real_select_i
);

  logic started;

  ams_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o(started)
  );

  logic        shadow_busy;
  logic        shadow_done;
  logic [31:0] shadow_result;

  ams_div u_shadow (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .start_i (start_i),
      .op_i    (op_i),
      .a_i     (a_i),
      .b_i     (b_i),
      .abort_i (abort_i),
      .busy_o  (shadow_busy),
      .done_o  (shadow_done),
      .result_o(shadow_result)
  );

  // Data registers without reset agree once the first divide has loaded them
  always_comb begin
    if (started && rst_ni) begin
      same_busy : assert (shadow_busy == real_busy_i);
      same_done : assert (shadow_done == real_done_i);
      same_result : assert (!real_done_i || shadow_result == real_result_i);
      same_state : assert (u_shadow.state_q == real_state_i);
      same_count : assert (u_shadow.count_q == real_count_i);
      same_data :
      assert (real_state_i == 2'd0
              || (u_shadow.quotient_q == real_quotient_i
                  && u_shadow.remainder_q == real_remainder_i
                  && u_shadow.divisor_q == real_divisor_i
                  && u_shadow.divisor_triple_q == real_divisor_triple_i
                  && {u_shadow.remainder_select_q, u_shadow.negate_quotient_q,
                      u_shadow.negate_remainder_q} == real_select_i));
    end
  end

endmodule
