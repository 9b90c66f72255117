// Cover points of the core side of debug
module ams_debug_cover
  import ams_pkg::*;
  import ams_backend_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        en_i,
    input logic                        enter_i,
    input logic             [     2:0] enter_cause_i,
    input priv_e                       priv_i,
    input logic             [ISSUE_WIDTH-1:0] bp_match_o,
    input logic             [ISSUE_WIDTH-1:0] bp_debug_o,
    input logic                        halted_q,
    input logic                        reg_access,
    input logic                        reg_is_gpr,
    input logic                        reg_is_csr,
    input logic                        reg_csr_illegal_i,
    input logic                        havereset_q,
    input logic                        ackhavereset_i
);
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  ebreak_entry_machine : cover property (enter_i && enter_cause_i == DEBUG_CAUSE_EBREAK && priv_i == PRIV_M);
  ebreak_entry_user : cover property (enter_i && enter_cause_i == DEBUG_CAUSE_EBREAK && priv_i == PRIV_U);
  comparator_debug_action : cover property (|(bp_match_o & bp_debug_o));
  comparator_exception_action : cover property (|(bp_match_o & ~bp_debug_o));

  // Register port errors, each alone
  register_error_running : cover property (reg_access && !halted_q);
  register_error_bad_number : cover property (reg_access && halted_q && !reg_is_gpr && !reg_is_csr);
  register_error_illegal_csr : cover property (reg_access && halted_q && reg_is_csr && reg_csr_illegal_i);

  havereset_acknowledged : cover property (havereset_q && ackhavereset_i);
endmodule

// A divide abandoned by a debug entry. Commit has no clock, so this is an
// immediate cover and counts evaluations.
module ams_wb_commit_cover (
    input logic hold_i,
    input logic debug_enter_o,
    input logic div_flush_o
);
  always_comb begin
    divide_abandoned_by_debug_entry : cover (!hold_i && debug_enter_o && div_flush_o);
  end
endmodule

bind ams_debug ams_debug_cover u_debug_cover (.*);
bind ams_wb_commit ams_wb_commit_cover u_wb_commit_cover (.*);
