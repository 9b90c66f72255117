// Debug control invariants
module ams_debug_checker
  import ams_pkg::*;
  import ams_backend_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       en_i,
    input logic       halted_q,
    input logic       step_active_q,
    input logic       step_issued_q,
    input logic [2:0] dcsr_cause_q,
    input logic       issue_i,
    input logic       enter_i,
    input logic [2:0] enter_cause_i,
    input logic       resume_i,
    input logic       reg_req_i,
    input logic       reg_done_o,
    input logic       reg_error_o,
    input logic       reg_gpr_we_o,
    input logic       reg_csr_valid_o
);

  // Issue
  assert property (@(posedge clk_i) disable iff (!rst_ni) halted_q |-> !issue_i)
  else $error("issue while halted");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_active_q && step_issued_q) |-> !issue_i)
  else $error("a second instruction issued in a single step");

  // Entry and resume
  assert property (@(posedge clk_i) disable iff (!rst_ni) enter_i |-> !halted_q && en_i)
  else $error("debug entry while halted or frozen");

  assert property (@(posedge clk_i) disable iff (!rst_ni) resume_i |-> halted_q && en_i && !enter_i)
  else $error("resume while running or frozen");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enter_i |-> (enter_cause_i inside {DEBUG_CAUSE_EBREAK, DEBUG_CAUSE_TRIGGER,
                                       DEBUG_CAUSE_HALTREQ, DEBUG_CAUSE_STEP}))
  else $error("debug entry with cause %0d", enter_cause_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) dcsr_cause_q <= DEBUG_CAUSE_STEP)
  else $error("dcsr.cause %0d out of range", dcsr_cause_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (enter_i && (enter_cause_i == DEBUG_CAUSE_STEP)) |-> step_active_q && step_issued_q)
  else $error("step cause without a step");

  // Register access port
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_done_o |-> $past(reg_req_i, 2))
  else $error("register access done without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_done_o |=> !reg_done_o)
  else $error("register access done for more than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_error_o |-> reg_done_o)
  else $error("register access error without done");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (reg_gpr_we_o || reg_csr_valid_o) |-> halted_q)
  else $error("register access made while running");

endmodule
