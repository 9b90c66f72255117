// Pipeline invariants of the back end
module ams_backend_checker
  import ams_pkg::*;
  import ams_backend_pkg::*;
  import ams_fpu_pkg::*;
#(
    parameter int unsigned FETCH_QUEUE_DEPTH = FETCH_QUEUE_DEPTH_DEFAULT
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            freeze_i,
    input logic                            running_q,
    input fetch_instr_t  [1:0]             fetch_instr_i,
    input decoded_t      [1:0]             id_decoded,
    input logic          [1:0]             id_issue,
    input logic                            redirect_valid,
    input logic                            ex_redirect_odd,
    input logic                            wb_redirect_odd,
    input logic                            issue_frozen,
    input logic                            issue_released,
    input logic                            div_busy,
    input logic                            div_busy_unit,
    input logic                            div_done,
    input pipe_entry_t                     div_entry,
    input ex_entry_t     [1:0]             ex_q,
    input pipe_entry_t   [1:0]             wb_q,
    input logic          [1:0]             regfile_we,
    input logic          [1:0][REG_AW-1:0] regfile_waddr,
    input logic          [4:0][REG_AW-1:0] regfile_raddr,
    input logic                            fpu_valid_wb,
    input logic                            fpu_iter_busy,
    input fpu_flags_t                      fflags,
    input logic                            debug_halted,
    input logic                            stack_restore,
    // The cycle number is not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input commit_trace_t                   commit_trace_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  function automatic logic [31:0] length_of(logic [1:0] opcode_low);
    return (opcode_low == 2'b11) ? 32'd4 : 32'd2;
  endfunction

  // Commit order
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_trace_o.lane1.valid |-> commit_trace_o.lane0.valid && !commit_trace_o.lane0.trap &&
        (commit_trace_o.lane1.pc == commit_trace_o.lane0.pc + length_of(
      commit_trace_o.lane0.instr[1:0]
  )))
  else
    $error(
        "lane 1 at %h does not follow lane 0 at %h",
        commit_trace_o.lane1.pc,
        commit_trace_o.lane0.pc
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    freeze_i |-> !commit_trace_o.lane0.valid && !commit_trace_o.lane1.valid)
  else $error("commit in a frozen cycle");

  // Issue
  assert property (@(posedge clk_i) disable iff (!rst_ni) id_issue[1] |-> id_issue[0])
  else $error("slot B issued without slot A");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (redirect_valid || freeze_i || !running_q) |-> (id_issue == '0))
  else $error("issue in a redirect or frozen cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) div_busy |-> (id_issue == '0))
  else $error("issue while a divide runs");

  assert property (@(posedge clk_i) disable iff (!rst_ni) div_busy_unit |-> div_busy)
  else $error("divider busy without a divide in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (div_done && !freeze_i) |-> div_entry.valid && !wb_q[0].valid && !wb_q[1].valid)
  else $error("divide finished with no divide waiting or with WB busy");

  // Fetch keeps bit 0 of a target for the first instruction's mtval, which
  // only the boot address may need
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ex_redirect_odd && !wb_redirect_odd)
  else $error("odd redirect target from EX or WB");

  // From the release on, the aligner never waits for instruction bytes. The
  // rule holds only from the default queue depth up, because a shorter queue
  // cannot keep two 32-bit instructions a cycle flowing.
  if (FETCH_QUEUE_DEPTH >= FETCH_QUEUE_DEPTH_DEFAULT) begin : gen_no_starvation
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (running_q && !freeze_i && !redirect_valid && issue_released && !issue_frozen &&
       !div_busy) |-> fetch_instr_i[0].valid)
    else $error("released stream has no instruction in slot 0");
  end

  // Static prediction as the fetch unit applied it
  for (genvar slot = 0; slot < 2; slot++) begin : gen_prediction
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (running_q && fetch_instr_i[slot].valid && !fetch_instr_i[slot].fault) |->
          (fetch_instr_i[slot].pred_taken == ((id_decoded[slot].cls == CLASS_JAL) ||
           ((id_decoded[slot].cls == CLASS_BRANCH) && id_decoded[slot].imm[31]))))
    else
      $error(
          "slot %0d at %h: prediction bit does not follow the static rule",
          slot,
          fetch_instr_i[slot].pc
      );
  end

  // Instructions that issue alone stay in pipe 0, memory ops in pipe 1
  assert property (@(posedge clk_i) disable iff (!rst_ni) ex_q[1].valid |-> !issues_alone(
      ex_q[1].dec.cls
  ) && !is_transfer(
      ex_q[1].dec.cls
  ))
  else $error("pipe 1 holds a %s", ex_q[1].dec.cls.name());

  assert property (@(posedge clk_i) disable iff (!rst_ni) ex_q[0].valid |-> !is_mem(
      ex_q[0].dec.cls
  ))
  else $error("pipe 0 holds a memory op");

  // Register write ports
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (regfile_we == 2'b11) |-> (regfile_waddr[0] != regfile_waddr[1]))
  else $error("both write ports write x%0d", regfile_waddr[0]);

  // Float ops
  assert property (@(posedge clk_i) disable iff (!rst_ni) fpu_iter_busy |-> (id_issue == '0))
  else $error("issue while fdiv.s or fsqrt.s runs");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fpu_iter_busy |-> div_busy)
  else $error("fdiv.s or fsqrt.s busy with none in flight");

  for (genvar pipe = 0; pipe < 2; pipe++) begin : gen_float_wb
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wb_q[pipe].valid && (wb_q[pipe].dec.cls == CLASS_FPU)) |-> fpu_valid_wb)
    else $error("float op in WB of pipe %0d without a result from the FPU", pipe);
  end

  // The rs3 port reads for the multiply-add that issues
  for (genvar slot = 0; slot < 2; slot++) begin : gen_rs3
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (id_issue[slot] && id_decoded[slot].rs3_en) |-> (regfile_raddr[4] == id_decoded[slot].rs3))
    else $error("rs3 port does not read for the multiply-add in slot %0d", slot);
  end

  // fflags moves only when a float op commits, a CSR instruction writes it,
  // a stacked mret restores it or the debug port accesses CSRs
  logic float_in_wb;
  logic fflags_csr_write;
  logic fflags_may_change;

  assign float_in_wb = (wb_q[0].valid && (wb_q[0].dec.cls == CLASS_FPU)) ||
      (wb_q[1].valid && (wb_q[1].dec.cls == CLASS_FPU)) ||
      (div_done && div_entry.valid && (div_entry.dec.cls == CLASS_FPU_ITER));
  assign fflags_csr_write = wb_q[0].valid && (wb_q[0].dec.cls == CLASS_CSR) &&
      wb_q[0].dec.csr_write &&
      ((wb_q[0].dec.csr_addr == CSR_FFLAGS) || (wb_q[0].dec.csr_addr == CSR_FCSR));
  assign fflags_may_change = !freeze_i && (float_in_wb || fflags_csr_write || debug_halted ||
      stack_restore);

  assert property (@(posedge clk_i) disable iff (!rst_ni) (fflags != $past(
      fflags
  )) |-> $past(
      fflags_may_change
  ))
  else $error("fflags changed without a float commit or a write");

endmodule
