// Integer ALU, one per pipe
module ams_alu
  import ams_pkg::*;
(
    input  alu_op_e        op_i,
    input  logic    [31:0] a_i,
    input  logic    [31:0] b_i,
    output logic    [31:0] result_o
);

  localparam int unsigned SHAMT_W = 5;

  logic [       31:0] sum;
  logic [       32:0] difference;
  logic [SHAMT_W-1:0] shamt;
  logic               less_signed;
  logic               less_unsigned;
  logic [       31:0] shift_left;
  // The extension bit above the result carries the sign in and is dropped
  // verilator lint_off UNUSEDSIGNAL
  logic [       32:0] shift_right_wide;
  // verilator lint_on UNUSEDSIGNAL
  logic [       31:0] shift_right;

  // Adder and subtractor
  assign sum = a_i + b_i;
  assign difference = {1'b0, a_i} - {1'b0, b_i};

  // Compares from the subtractor's borrow
  assign less_unsigned = difference[32];
  assign less_signed = (a_i[31] != b_i[31]) ? a_i[31] : less_unsigned;

  // Shifts
  assign shamt = b_i[SHAMT_W-1:0];
  assign shift_left = a_i << shamt;
  assign shift_right_wide = $unsigned($signed({(op_i == ALU_SRA) & a_i[31], a_i}) >>> shamt);
  assign shift_right = shift_right_wide[31:0];

  always_comb begin
    unique case (op_i)
      ALU_ADD:   result_o = sum;
      ALU_SUB:   result_o = difference[31:0];
      ALU_SLL:   result_o = shift_left;
      ALU_SLT:   result_o = {31'd0, less_signed};
      ALU_SLTU:  result_o = {31'd0, less_unsigned};
      ALU_XOR:   result_o = a_i ^ b_i;
      ALU_SRL:   result_o = shift_right;
      ALU_SRA:   result_o = shift_right;
      ALU_OR:    result_o = a_i | b_i;
      ALU_AND:   result_o = a_i & b_i;
      ALU_PASSB: result_o = b_i;
      default:   result_o = '0;
    endcase
  end

endmodule
