// Issue control invariants
module ams_issue_checker
  import ams_pkg::*;
  import ams_backend_pkg::*;
  import ams_fpu_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           hold_i,
    input logic           run_i,
    input logic     [1:0] issue_o,
    input decoded_t [1:0] decoded_i,
    input logic     [1:0] dynamic_rm_i,
    input logic           frm_write_busy_i,
    input logic           frozen_o,
    input logic           released_o,
    input logic     [2:0] release_wait_q,
    input logic     [1:0] freeze_q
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

  // Float ops
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue_o == 2'b11) |-> !(is_float(
      decoded_i[0].cls
  ) && is_float(
      decoded_i[1].cls
  )))
  else $error("two float ops issued as a pair");

  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o[1] |-> !is_iterative(
      decoded_i[0].cls
  ))
  else $error("slot B issued behind a divide, fdiv.s or fsqrt.s");

  for (genvar slot = 0; slot < 2; slot++) begin : gen_float
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (issue_o[slot] && dynamic_rm_i[slot]) |-> !frm_write_busy_i)
    else $error("dynamic-rm float op in slot %0d issued while frm is being written", slot);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (issue_o[slot] && decoded_i[slot].rs3_en) |-> (decoded_i[slot].cls == CLASS_FPU) &&
          (decoded_i[slot].fpu_op inside {FPU_MADD, FPU_MSUB, FPU_NMSUB, FPU_NMADD}))
    else $error("slot %0d issued with rs3 but is no multiply-add", slot);
  end

endmodule
