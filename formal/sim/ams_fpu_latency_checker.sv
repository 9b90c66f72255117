// Float op commit cycle in the hart, the simulator form of ams_fpu_latency_props
module ams_fpu_latency_checker
  import ams_pkg::*;
  import ams_backend_pkg::*;
  import ams_fpu_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         moving_i,
    input logic             [1:0]       issue_i,
    input decoded_t         [1:0]       decoded_i,
    input logic             [1:0]       issue_exc_i,
    input logic                         slot_a_pipe1_i,
    input logic                         ex_redirect_i,
    input logic                         wb_redirect_i,
    input logic                         slave_refetch_i,
    input logic                         halted_i,
    input logic                         wfi_wait_i,
    input logic             [1:0]       retire_i,
    input logic                         iter_retire_i,
    input logic             [1:0]       we_i,
    input logic             [1:0][ 4:0] waddr_i,
    input logic             [1:0][31:0] wdata_i,
    input fpu_flags_t                   fflags_i,
    input logic                         fpu_valid_wb_i,
    input logic             [     31:0] fpu_result_i,
    input fpu_flags_t                   fpu_flags_i,
    input logic                         iter_done_i,
    input logic             [     31:0] iter_result_i,
    input fpu_flags_t                   iter_flags_i,
    input pipe_entry_t      [1:0]       wb_entry_i,
    // Register stacking: the sequencer's register writes and the fcsr
    // restore of a stacked mret
    input logic             [1:0]       stack_we_i,
    input logic                         fcsr_restore_i
);

  localparam int unsigned PIPE_AGE = 3;
  localparam int unsigned ITER_AGE = 18;
  localparam int unsigned AGE_W = 5;

  // Issue
  logic [1:0] issue_pipe;
  logic [1:0] issue_float;
  logic [1:0] issue_iter;
  logic [1:0] issue_iter_float;
  logic [1:0] issue_to_pipe;
  logic       flush_at_issue;

  assign issue_pipe = {!slot_a_pipe1_i, slot_a_pipe1_i};
  assign flush_at_issue = ex_redirect_i || wb_redirect_i;

  for (genvar slot = 0; slot < 2; slot++) begin : gen_issue
    assign issue_float[slot] = moving_i && issue_i[slot] && decoded_i[slot].cls == CLASS_FPU;
    assign issue_iter[slot] = moving_i && issue_i[slot] && is_iterative(decoded_i[slot].cls);
    assign issue_iter_float[slot] = moving_i && issue_i[slot]
        && decoded_i[slot].cls == CLASS_FPU_ITER;
    assign issue_to_pipe[slot] = moving_i && ((issue_i[0] && issue_pipe[0] == slot)
                                              || (issue_i[1] && issue_pipe[1] == slot));
  end

  // Pipelined op, live or dropped, at each moving cycle after issue
  for (genvar slot = 0; slot < 2; slot++) begin : gen_slot
    localparam logic SLOT_B = slot == 1;

`ifndef VERILATOR
    // Verilator does not evaluate goto repetition ([->1]) and reports these
    // five properties as failing on correct runs, so its coverage runs leave
    // them out. The simulator runs of every program and the proof check them.
    sequence live_issue;
      moving_i && issue_float[slot] && !issue_exc_i[slot] && !flush_at_issue;
    endsequence

    property commits_in_third_cycle;
      logic [4:0] rd;
      logic       pipe;
      (live_issue, rd = decoded_i[slot].rd, pipe = issue_pipe[slot])
      ##1 (moving_i[->1] ##0 !(wb_redirect_i || (ex_redirect_i && SLOT_B)))
      ##1 (moving_i[->1] ##0 !wb_redirect_i)
      ##1 (moving_i[->1] ##0 !(slave_refetch_i || (wb_redirect_i && SLOT_B)))
      |-> retire_i[pipe] && fpu_valid_wb_i && we_i[pipe] == (rd != '0)
          && (rd == '0 || (waddr_i[pipe] == rd && wdata_i[pipe] == fpu_result_i));
    endproperty

    property dropped_at_issue;
      logic pipe;
      (moving_i && issue_float[slot] && (issue_exc_i[slot] || flush_at_issue),
       pipe = issue_pipe[slot])
      ##1 moving_i[->PIPE_AGE] |-> !retire_i[pipe] && (halted_i || !we_i[pipe] || stack_we_i[pipe]);
    endproperty

    property dropped_in_ex;
      logic pipe;
      (live_issue, pipe = issue_pipe[slot])
      ##1 (moving_i[->1] ##0 (wb_redirect_i || (ex_redirect_i && SLOT_B)))
      ##1 moving_i[->2] |-> !retire_i[pipe] && (halted_i || !we_i[pipe] || stack_we_i[pipe]);
    endproperty

    property dropped_in_mem;
      logic pipe;
      (live_issue, pipe = issue_pipe[slot])
      ##1 moving_i[->1] ##1 (moving_i[->1] ##0 wb_redirect_i)
      ##1 moving_i[->1] |-> !retire_i[pipe] && (halted_i || !we_i[pipe] || stack_we_i[pipe]);
    endproperty

    property iter_commits_in_cycle_18;
      logic [4:0] rd;
      (moving_i && issue_iter_float[slot] && !issue_exc_i[slot] && !flush_at_issue,
       rd = decoded_i[slot].rd)
      ##1 (moving_i[->1] ##0 !(wb_redirect_i || (ex_redirect_i && SLOT_B)))
      ##1 ((!moving_i || !wb_redirect_i) throughout moving_i[->ITER_AGE-2])
      ##1 (moving_i[->1] ##0 !slave_refetch_i)
      |-> iter_done_i && we_i[0] == (rd != '0)
          && (rd == '0 || (waddr_i[0] == rd && wdata_i[0] == iter_result_i));
    endproperty

    commits_in_third_cycle_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) commits_in_third_cycle)
    else $error("float op of slot %0d not committed in its third moving cycle", slot);

    dropped_at_issue_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dropped_at_issue)
    else $error("float op of slot %0d dropped at issue still commits", slot);

    dropped_in_ex_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dropped_in_ex)
    else $error("float op of slot %0d flushed in EX still commits", slot);

    dropped_in_mem_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dropped_in_mem)
    else $error("float op of slot %0d flushed in MEM still commits", slot);

    iter_commits_in_cycle_18_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) iter_commits_in_cycle_18)
    else $error("fdiv.s or fsqrt.s of slot %0d not committed in moving cycle 18", slot);
`endif
  end

  // Records of the ops in flight, for the flags and the write ports
  typedef struct packed {
    logic valid;
    logic pipe;
    logic slot_b;
    logic dropped;
  } op_t;

  op_t  [PIPE_AGE:1]      op_q;
  logic [PIPE_AGE:1][1:0] issued_q;
  op_t                    new_op;

  always_comb begin
    new_op = '0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (issue_float[slot]) begin
        new_op = '{
            valid: 1'b1,
            pipe: issue_pipe[slot],
            slot_b: slot == 1,
            dropped: issue_exc_i[slot] || flush_at_issue
        };
      end
    end
  end

  // The stages hold while a wfi waits in WB, with nothing behind it
  logic advance;

  assign advance = moving_i && !wfi_wait_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q     <= '0;
      issued_q <= '0;
    end else if (advance) begin
      op_q[1] <= new_op;
      op_q[2] <= op_q[1];
      op_q[2].dropped <= op_q[1].dropped || wb_redirect_i || (ex_redirect_i && op_q[1].slot_b);
      op_q[3] <= op_q[2];
      op_q[3].dropped <= op_q[2].dropped || wb_redirect_i;
      issued_q <= {issued_q[PIPE_AGE-1:1], issue_to_pipe};
    end
  end

  // fdiv.s, fsqrt.s and integer divides
  logic             iter_valid_q;
  logic             iter_float_q;
  logic             iter_dropped_q;
  logic [AGE_W-1:0] iter_age_q;
  logic             iter_flush;
  logic             iter_commit;

  always_comb begin
    if (iter_age_q == AGE_W'(1)) begin
      iter_flush = wb_redirect_i || ex_redirect_i;
    end else if (iter_age_q < AGE_W'(ITER_AGE)) begin
      iter_flush = wb_redirect_i;
    end else begin
      iter_flush = slave_refetch_i;
    end
  end

  // A slave refetch in the last cycle drops the op unless an interrupt is
  // taken with it, so the back end's commit decides there
  assign iter_commit = moving_i && iter_valid_q && !iter_dropped_q && iter_retire_i
      && iter_age_q == AGE_W'(ITER_AGE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iter_valid_q   <= 1'b0;
      iter_float_q   <= 1'b0;
      iter_dropped_q <= 1'b0;
      iter_age_q     <= '0;
    end else if (moving_i) begin
      if (issue_iter != '0) begin
        iter_valid_q   <= 1'b1;
        iter_float_q   <= decoded_i[issue_iter[1]].cls == CLASS_FPU_ITER;
        iter_dropped_q <= flush_at_issue || issue_exc_i[issue_iter[1]];
        iter_age_q     <= AGE_W'(1);
      end else if (iter_valid_q) begin
        iter_valid_q   <= iter_age_q != AGE_W'(ITER_AGE);
        iter_dropped_q <= iter_dropped_q || iter_flush;
        iter_age_q     <= iter_age_q + AGE_W'(1);
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    moving_i && iter_valid_q && !iter_dropped_q && !iter_flush && iter_age_q < AGE_W'(ITER_AGE)
    |-> issue_i == '0)
  else $error("issue behind a running fdiv.s, fsqrt.s or divide");

  // Writes come from the group three moving cycles back or a finishing
  // divide, and the stacking sequencer's are left out
  for (genvar pipe = 0; pipe < 2; pipe++) begin : gen_port
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      we_i[pipe] && !halted_i && !stack_we_i[pipe] |-> moving_i && (issued_q[PIPE_AGE][pipe] || (pipe == 0 && iter_commit)))
    else $error("write on port %0d from no instruction", pipe);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    moving_i && op_q[PIPE_AGE].valid && op_q[PIPE_AGE].dropped |-> !retire_i[op_q[PIPE_AGE].pipe])
  else $error("dropped float op retires");

  // fflags takes exactly the flags of the ops that commit
  logic       fflags_write;
  fpu_flags_t flags_set;

  assign fflags_write = wb_entry_i[0].valid && wb_entry_i[0].dec.cls == CLASS_CSR
      && wb_entry_i[0].dec.csr_write && (wb_entry_i[0].dec.csr_addr == CSR_FFLAGS
                                         || wb_entry_i[0].dec.csr_addr == CSR_FCSR);

  always_comb begin
    flags_set = '0;
    if (moving_i && op_q[PIPE_AGE].valid && retire_i[op_q[PIPE_AGE].pipe]) begin
      flags_set = flags_set | fpu_flags_i;
    end
    if (iter_commit && iter_float_q) flags_set = flags_set | iter_flags_i;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !fflags_write && !halted_i && !fcsr_restore_i |=> fflags_i == $past(fflags_i | flags_set))
  else $error("fflags %b differs from the flags of the committed float ops", fflags_i);

endmodule
