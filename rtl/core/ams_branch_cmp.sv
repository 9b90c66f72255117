// Branch condition of pipe 0
module ams_branch_cmp
  import ams_pkg::*;
(
    input  branch_op_e        op_i,
    input  logic       [31:0] a_i,
    input  logic       [31:0] b_i,
    output logic              taken_o
);

  logic equal;
  logic less_signed;
  logic less_unsigned;

  assign equal = a_i == b_i;
  assign less_unsigned = a_i < b_i;
  assign less_signed = $signed(a_i) < $signed(b_i);

  always_comb begin
    unique case (op_i)
      BR_EQ:   taken_o = equal;
      BR_NE:   taken_o = !equal;
      BR_LT:   taken_o = less_signed;
      BR_GE:   taken_o = !less_signed;
      BR_LTU:  taken_o = less_unsigned;
      BR_GEU:  taken_o = !less_unsigned;
      default: taken_o = 1'b0;
    endcase
  end

endmodule
