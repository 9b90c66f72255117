// Issue control invariants
module ams_issue_checker
  import ams_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       hold_i,
    input logic       run_i,
    input logic [1:0] issue_o,
    input logic       frozen_o,
    input logic       released_o,
    input logic [2:0] release_wait_q,
    input logic [1:0] freeze_q
);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (hold_i || !run_i || frozen_o || !released_o) |-> (issue_o == '0))
  else $error("issue in a held, frozen or unreleased cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o[1] |-> issue_o[0])
  else $error("slot B issued without slot A");

  // The longest wait is an interrupt entry's
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_wait_q <= 3'd6)
  else $error("release wait %0d out of range", release_wait_q);

  // A store's second frozen cycle always follows its first
  assert property (@(posedge clk_i) disable iff (!rst_ni) freeze_q[1] |-> freeze_q[0])
  else $error("second store freeze without the first");

endmodule
