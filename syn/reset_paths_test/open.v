// The same two harts with sleep_o and the compare input left open
module ams_top (clk_i, run_i, d_i, sleep_o, owed_o, compare_o);
  input clk_i;
  input run_i;
  input d_i;
  output sleep_o;
  output owed_o;
  output compare_o;
  wire one, hart_rst_qn, hart_rst_n, hart_block, hart_open;
  wire d1_qn, d1, d2_qn, checker_rst_n;
  wire b1_qn, b1, b2_qn, \gen_lockstep.checker_block_q[1] , checker_open;
  wire x_qn, x, y_qn, cx_qn, cx, hold, owed_qn, cmp_d, cmp_qn;

  TIEHIx1_ASAP7_75t_R tie (.H(one));

  // Reset control
  DFFASRHQNx1_ASAP7_75t_R \u_reset_ctrl.hart_rst_n_q  (.CLK(clk_i), .D(run_i), .QN(hart_rst_qn), .RESETN(one), .SETN(one));
  INVx1_ASAP7_75t_R hart_rst_inv (.A(hart_rst_qn), .Y(hart_rst_n));
  NAND2xp5_ASAP7_75t_R block_nand (.A(run_i), .B(hart_rst_n), .Y(hart_block));
  INVx1_ASAP7_75t_R block_inv (.A(hart_block), .Y(hart_open));

  // Checker reset and block, two cycles later
  DFFASRHQNx1_ASAP7_75t_R \gen_lockstep.u_lockstep.u_in_line.rst_d1_q  (.CLK(clk_i), .D(hart_rst_n), .QN(d1_qn), .RESETN(one), .SETN(one));
  INVx1_ASAP7_75t_R d1_inv (.A(d1_qn), .Y(d1));
  DFFASRHQNx1_ASAP7_75t_R \gen_lockstep.u_lockstep.u_in_line.rst_d2_q  (.CLK(clk_i), .D(d1), .QN(d2_qn), .RESETN(one), .SETN(one));
  INVx1_ASAP7_75t_R d2_inv (.A(d2_qn), .Y(checker_rst_n));
  DFFASRHQNx1_ASAP7_75t_R \gen_lockstep.block_d1_q  (.CLK(clk_i), .D(hart_block), .QN(b1_qn), .RESETN(one), .SETN(one));
  INVx1_ASAP7_75t_R b1_inv (.A(b1_qn), .Y(b1));
  DFFASRHQNx1_ASAP7_75t_R \gen_lockstep.block_d2_q  (.CLK(clk_i), .D(b1), .QN(b2_qn), .RESETN(one), .SETN(one));
  INVx1_ASAP7_75t_R b2_inv (.A(b2_qn), .Y(\gen_lockstep.checker_block_q[1] ));
  INVx1_ASAP7_75t_R checker_block_inv (.A(\gen_lockstep.checker_block_q[1] ), .Y(checker_open));

  // Main hart, with a flop inside it behind the first
  DFFASRHQNx1_ASAP7_75t_R \u_core.x_q  (.CLK(clk_i), .D(d_i), .QN(x_qn), .RESETN(hart_rst_n), .SETN(one));
  INVx1_ASAP7_75t_R x_inv (.A(x_qn), .Y(x));
  DFFASRHQNx1_ASAP7_75t_R \u_core.y_q  (.CLK(clk_i), .D(x), .QN(y_qn), .RESETN(hart_rst_n), .SETN(one));

  // Checker hart
  DFFASRHQNx1_ASAP7_75t_R \gen_lockstep.u_checker_core.x_q  (.CLK(clk_i), .D(d_i), .QN(cx_qn), .RESETN(checker_rst_n), .SETN(one));
  INVx1_ASAP7_75t_R cx_inv (.A(cx_qn), .Y(cx));

  // Running logic: slot counter, lockstep compare and a chip output
  AND2x2_ASAP7_75t_R hold_gate (.A(x), .B(hart_open), .Y(hold));
  DFFASRHQNx1_ASAP7_75t_R \u_slot_counter.owed_q  (.CLK(clk_i), .D(hold), .QN(owed_qn), .RESETN(one), .SETN(one));
  INVx1_ASAP7_75t_R owed_inv (.A(owed_qn), .Y(owed_o));
  BUFx2_ASAP7_75t_R compare_gate (.A(cx), .Y(cmp_d));
  DFFASRHQNx1_ASAP7_75t_R \gen_lockstep.u_lockstep.u_out_line.checker_cmp_q  (.CLK(clk_i), .D(cmp_d), .QN(cmp_qn), .RESETN(one), .SETN(one));
  INVx1_ASAP7_75t_R cmp_inv (.A(cmp_qn), .Y(compare_o));
  BUFx2_ASAP7_75t_R sleep_gate (.A(x), .Y(sleep_o));
endmodule
