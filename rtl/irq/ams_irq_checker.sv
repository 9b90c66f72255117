// Interrupt controller handshake rules and request invariants
module ams_irq_checker
  import ams_irq_pkg::*;
#(
    parameter int unsigned NUM_IRQ = 64
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  req_o,
    input logic [  IRQ_ID_W-1:0] req_id_o,
    input logic [IRQ_PRIO_W-1:0] req_prio_o,
    input logic                  take_i,
    input logic                  mret_i,
    input logic                  restore_i,
    input logic [IRQ_PRIO_W-1:0] restore_level_i,
    input logic [IRQ_PRIO_W-1:0] restore_saved_i,
    input logic                  exception_i,
    input logic                  chain_o,
    input logic [  IRQ_ID_W-1:0] chain_id_o,
    input logic                  chain_take_i,
    input logic [          31:0] req_vector_o,
    input logic [          31:0] chain_vector_o,
    input logic [IRQ_PRIO_W-1:0] level_o,
    input logic                  wake_o,
    input logic                  csr_hit_o,
    input logic                  csr_write,
    input logic                  flush_c0,
    input logic [   NUM_IRQ-1:0] enable_q,
    input logic [   NUM_IRQ-1:0] edge_pend_q,
    input logic [   NUM_IRQ-1:0] irq_rise_c0,
    input logic [IRQ_PRIO_W-1:0] thresh_q,
    input logic [IRQ_PRIO_W-1:0] saved_q,
    input logic [VEC_BASE_W-1:0] vec_base_q
);

  logic [31:0] expected_vector;
  logic [IRQ_MAX-1:0] enable_wide;

  assign enable_wide = IRQ_MAX'(enable_q);

  assign expected_vector = {vec_base_q + VEC_BASE_W'(req_id_o), 2'b00};

  // Back end handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> req_o)
  else $error("interrupt taken without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_take_i |-> mret_i && chain_o)
  else $error("tail chain taken outside an mret with chain_o");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_i && mret_i))
  else $error("take and mret in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(csr_write && (take_i || mret_i || exception_i)))
  else $error("controller CSR write in a take, mret or exception cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) exception_i |-> !take_i && !mret_i)
  else $error("exception entry beside a take or an mret");

  // Requests agree with the current state
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_o |-> req_prio_o > level_o && req_prio_o > thresh_q
              && 32'(req_id_o) < NUM_IRQ && enable_wide[req_id_o])
  else $error("request below the level or threshold, or from a disabled source");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chain_o |-> req_prio_o > saved_q && req_prio_o > thresh_q
                && chain_id_o == req_id_o && enable_wide[chain_id_o])
  else $error("chain candidate below the saved level or threshold");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_o || chain_o |-> req_vector_o == expected_vector && chain_vector_o == expected_vector)
  else $error("vector address is not base + 4 * id");

  // An emptied tree shows nothing for two cycles
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_c0 |=> !req_o && !chain_o ##1 !req_o && !chain_o)
  else $error("request shown from a flushed tree");

  // Level moves
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |=> level_o == $past(
      req_prio_o
  ) && saved_q == $past(
      level_o
  ))
  else $error("entry did not save and raise the level");

  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_take_i |=> level_o == $past(
      req_prio_o
  ) && $stable(
      saved_q
  ))
  else $error("tail chain did not keep the saved level");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    restore_i |-> !take_i && !mret_i && !exception_i && !chain_take_i)
  else $error("frame restore beside a take, an mret or an exception");

  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_i |=> level_o == $past(
      restore_level_i
  ) && saved_q == $past(
      restore_saved_i
  ))
  else $error("frame restore did not set both levels");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mret_i && !chain_take_i |=> level_o == $past(
      saved_q
  ))
  else $error("mret did not restore the saved level");

  assert property (@(posedge clk_i) disable iff (!rst_ni) exception_i |=> saved_q == $past(
      level_o
  ) && $stable(
      level_o
  ))
  else $error("exception entry did not save the level");

  // Edge pending bits are set by rising edges only
  assert property (@(posedge clk_i) disable iff (!rst_ni) (edge_pend_q & ~$past(
      edge_pend_q
  ) & ~$past(
      irq_rise_c0
  )) == '0)
  else $error("edge pending bit set without a rising edge");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_o, chain_o, wake_o, csr_hit_o, level_o}
  ))
  else $error("controller output unknown");

endmodule
