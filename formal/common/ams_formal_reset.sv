// Proof start: reset is asserted in the first cycle, free after that
module ams_formal_reset (
    input  logic clk_i,
    input  logic rst_ni,
    output logic started_o
);

  // An initial value is fine here because this module is never synthesized
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  assign started_o = !first_q;

endmodule
