// Multiplier pipeline checks
module ams_mul_checker
  import ams_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              en_i,
    input logic              valid_ex_i,
    input muldiv_op_e        op_ex_i,
    input logic              valid_mem_q,
    input logic              valid_wb_o,
    input logic       [31:0] result_wb_o
);

  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i && valid_ex_i |-> !op_ex_i[2])
  else $error("divide op sent to the multiplier");

  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i |=> (valid_mem_q == $past(
      valid_ex_i
  )) && (valid_wb_o == $past(
      valid_mem_q
  )))
  else $error("multiplier stage lost or gained an op");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !en_i |=> $stable(valid_wb_o))
  else $error("multiplier moved in a frozen cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !en_i && valid_wb_o |=> $stable(
      result_wb_o
  ))
  else $error("multiplier result changed in a frozen cycle");

endmodule

bind ams_mul ams_mul_checker u_mul_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .en_i       (en_i),
    .valid_ex_i (valid_ex_i),
    .op_ex_i    (op_ex_i),
    .valid_mem_q(valid_mem_q),
    .valid_wb_o (valid_wb_o),
    .result_wb_o(result_wb_o)
);
