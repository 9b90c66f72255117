// FPU pipeline and divide/square-root protocol checks
module ams_fpu_checker
  import ams_fpu_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              en_i,
    input logic              valid_ex_i,
    input fpu_op_e           op_ex_i,
    input fpu_rm_e           rm_ex_i,
    input logic              valid_wb_o,
    input logic       [31:0] result_wb_o,
    input fpu_flags_t        flags_wb_o,
    input logic              iter_start_i,
    input fpu_rm_e           iter_rm_i,
    input logic              iter_abort_i,
    input logic              iter_busy_o,
    input logic              iter_done_o,
    input logic       [31:0] iter_result_o,
    input fpu_flags_t        iter_flags_o
);

  localparam int unsigned DONE_AFTER = 17;
  localparam int unsigned COUNT_W = $clog2(DONE_AFTER + 1);

  function automatic logic legal_rm(fpu_rm_e rm);
    return rm inside {RM_RNE, RM_RTZ, RM_RDN, RM_RUP, RM_RMM};
  endfunction

  // Pipelined ops: valid moves one stage on every enabled cycle
  logic valid_mem_q;
  logic valid_wb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_mem_q <= 1'b0;
      valid_wb_q  <= 1'b0;
    end else if (en_i) begin
      valid_mem_q <= valid_ex_i;
      valid_wb_q  <= valid_mem_q;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_wb_o == valid_wb_q)
  else $error("FPU result not two enabled cycles after its EX cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_wb_o |-> !$isunknown(
      {result_wb_o, flags_wb_o}
  ))
  else $error("FPU result or flags unknown in WB");

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_ex_i |-> legal_rm(rm_ex_i))
  else $error("FPU op in EX with a dynamic or reserved rounding mode");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_ex_i |-> !(op_ex_i inside {FPU_DIV, FPU_SQRT}))
  else $error("divide or square root sent to the pipelined FPU");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !en_i && valid_wb_o |=> $stable(
      {result_wb_o, flags_wb_o}
  ))
  else $error("FPU result changed in a frozen cycle");

  // Divide and square root: enabled cycles since the accepted start
  logic               running_q;
  logic [COUNT_W-1:0] enabled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      enabled_q <= '0;
    end else if (en_i) begin
      if (iter_abort_i) begin
        running_q <= 1'b0;
      end else if (iter_start_i) begin
        running_q <= 1'b1;
        enabled_q <= COUNT_W'(1);
      end else if (running_q) begin
        running_q <= enabled_q != COUNT_W'(DONE_AFTER);
        enabled_q <= enabled_q + COUNT_W'(1);
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    iter_done_o == (running_q && (enabled_q == COUNT_W'(DONE_AFTER))))
  else $error("divide or square root done outside cycle s+17, or after an abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni) iter_busy_o == running_q)
  else $error("divide or square root busy disagrees with the running op");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    en_i && iter_start_i && !iter_abort_i |-> !iter_busy_o || iter_done_o)
  else $error("divide or square root started while another runs");

  assert property (@(posedge clk_i) disable iff (!rst_ni) iter_start_i |-> legal_rm(iter_rm_i))
  else $error("divide or square root with a dynamic or reserved rounding mode");

  assert property (@(posedge clk_i) disable iff (!rst_ni) iter_done_o |-> !$isunknown(
      {iter_result_o, iter_flags_o}
  ))
  else $error("divide or square root result unknown when done");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !en_i && iter_done_o |=> $stable(
      {iter_result_o, iter_flags_o}
  ))
  else $error("divide or square root result changed in a frozen cycle");

endmodule
