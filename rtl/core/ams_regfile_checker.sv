// Register file write port check
module ams_regfile_checker
  import ams_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [1:0]             we_i,
    input logic [1:0][REG_AW-1:0] waddr_i
);

  // Both ports naming one register would leave the result to port priority
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(we_i[0] && we_i[1] && (waddr_i[0] == waddr_i[1]) && (waddr_i[0] != '0)))
  else $error("both write ports write x%0d", waddr_i[0]);

endmodule

bind ams_regfile ams_regfile_checker u_regfile_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (we_i),
    .waddr_i(waddr_i)
);
