// Timing and protocol checks of the iterative divide and square root
module ams_fpu_divsqrt_checker
  import ams_fpu_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              en_i,
    input logic              start_i,
    input logic              abort_i,
    input logic              busy_o,
    input logic              done_o,
    input logic       [31:0] result_o,
    input fpu_flags_t        flags_o
);

  localparam int unsigned DONE_AFTER = 17;
  localparam int unsigned COUNT_W = 5;

  // Enabled cycles since the accepted start, counted apart from the unit
  logic               running_q;
  logic [COUNT_W-1:0] enabled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      enabled_q <= '0;
    end else if (en_i) begin
      if (abort_i) begin
        running_q <= 1'b0;
      end else if (start_i) begin
        running_q <= 1'b1;
        enabled_q <= COUNT_W'(1);
      end else if (running_q) begin
        running_q <= enabled_q != COUNT_W'(DONE_AFTER);
        enabled_q <= enabled_q + COUNT_W'(1);
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    running_q && (enabled_q == COUNT_W'(DONE_AFTER)) |-> done_o)
  else $error("divide or square root not done 17 cycles after its start");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o |-> running_q && (enabled_q == COUNT_W'(DONE_AFTER)))
  else $error("divide or square root done without a start 17 cycles before");

  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o == running_q)
  else $error("busy disagrees with the running operation");

  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i && abort_i |=> !busy_o && !done_o)
  else $error("not idle after an abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !$isunknown(
      result_o
  ) && !$isunknown(
      flags_o
  ))
  else $error("unknown result or flags while done");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !en_i && done_o |=> $stable(
      result_o
  ) && $stable(
      flags_o
  ))
  else $error("result changed in a frozen cycle");

endmodule
