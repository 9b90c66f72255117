// Divider timing and protocol checks
module ams_div_checker
  import ams_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              en_i,
    input logic              start_i,
    input muldiv_op_e        op_i,
    input logic              abort_i,
    input logic              busy_o,
    input logic              done_o,
    input logic       [31:0] result_o
);

  localparam int unsigned DONE_AFTER = 17;

  // Enabled cycles since the accepted start, kept apart from the divider's own count
  logic       running_q;
  logic [4:0] enabled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      enabled_q <= '0;
    end else if (en_i) begin
      if (abort_i) begin
        running_q <= 1'b0;
      end else if (start_i) begin
        running_q <= 1'b1;
        enabled_q <= 5'd1;
      end else if (running_q) begin
        running_q <= enabled_q != 5'(DONE_AFTER);
        enabled_q <= enabled_q + 5'd1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o == (running_q && (enabled_q == 5'(DONE_AFTER))))
  else $error("divider done outside cycle s+17");

  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o == running_q)
  else $error("divider busy disagrees with the running divide");

  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i && start_i |-> op_i[2])
  else $error("multiply op sent to the divider");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    en_i && start_i && !abort_i |-> !busy_o || done_o)
  else $error("divide started while another runs");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !en_i && done_o |=> $stable(result_o))
  else $error("divider result changed in a frozen cycle");

endmodule

bind ams_div ams_div_checker u_div_checker (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (en_i),
    .start_i (start_i),
    .op_i    (op_i),
    .abort_i (abort_i),
    .busy_o  (busy_o),
    .done_o  (done_o),
    .result_o(result_o)
);
