// Float op commit cycle in the hart, counted in moving cycles, for the prover
module ams_fpu_latency_props
  import ams_pkg::*;
  import ams_backend_pkg::*;
  import ams_fpu_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         moving_i,
    // Issue
    input logic             [1:0]       issue_i,
    input decoded_t         [1:0]       decoded_i,
    input logic             [1:0]       issue_exc_i,
    input logic                         slot_a_pipe1_i,
    // Flush events
    input logic                         ex_redirect_i,
    input logic                         wb_redirect_i,
    input logic                         slave_refetch_i,
    input logic                         halted_i,
    input logic                         wfi_wait_i,
    // Commit
    input logic             [1:0]       retire_i,
    input logic                         iter_retire_i,
    input logic             [1:0]       we_i,
    input logic             [1:0][ 4:0] waddr_i,
    input logic             [1:0][31:0] wdata_i,
    input fpu_flags_t                   fflags_i,
    // FPU outputs
    input logic                         fpu_valid_wb_i,
    input logic             [     31:0] fpu_result_i,
    input fpu_flags_t                   fpu_flags_i,
    input logic                         iter_done_i,
    input logic             [     31:0] iter_result_i,
    input fpu_flags_t                   iter_flags_i,
    // Induction helpers
    input ex_entry_t        [1:0]       ex_entry_i,
    input pipe_entry_t      [1:0]       mem_entry_i,
    input pipe_entry_t      [1:0]       wb_entry_i,
    input pipe_entry_t                  div_entry_i,
    // Register stacking: the sequencer's register writes and the fcsr
    // restore of a stacked mret
    input logic             [1:0]       stack_we_i,
    input logic                         fcsr_restore_i,
    input logic                         stack_restore_i,
    input logic                         fpu_valid_mem_i,
    input logic             [1:0]       iter_state_i,
    input logic             [3:0]       iter_count_i,
    input logic             [1:0]       div_state_i,
    input logic             [3:0]       div_count_i
);

  localparam int unsigned PIPE_AGE = 3;
  localparam int unsigned ITER_AGE = 18;
  localparam int unsigned AGE_W = 5;
  localparam logic [1:0] ITER_STEP = 2'd1;
  localparam logic [1:0] ITER_DONE = 2'd2;

  typedef struct packed {
    logic             valid;
    logic             pipe;
    logic             slot_b;
    logic             exc;
    logic [REG_AW-1:0] rd;
    logic             flushed;
  } op_t;

  typedef struct packed {
    logic              valid;
    logic              float;
    logic              pipe;
    logic              slot_b;
    logic [REG_AW-1:0] rd;
    logic              flushed;
    logic [AGE_W-1:0]  age;
  } iter_t;

  logic started;

  ams_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o(started)
  );

  always_comb begin
    if (started) assume (rst_ni);
  end

  // Issue
  logic [1:0] issue_pipe;
  logic [1:0] issue_float;
  logic [1:0] issue_iter;
  logic [1:0] issue_to_pipe;

  assign issue_pipe = {!slot_a_pipe1_i, slot_a_pipe1_i};

  for (genvar slot = 0; slot < 2; slot++) begin : gen_slot
    assign issue_float[slot] = moving_i && issue_i[slot] && decoded_i[slot].cls == CLASS_FPU;
    assign issue_iter[slot] = moving_i && issue_i[slot] && is_iterative(decoded_i[slot].cls);
  end

  always_comb begin
    issue_to_pipe = '0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (moving_i && issue_i[slot]) issue_to_pipe[issue_pipe[slot]] = 1'b1;
    end
  end

  op_t new_op;

  always_comb begin
    new_op = '0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (issue_float[slot]) begin
        new_op = '{
            valid: 1'b1,
            pipe: issue_pipe[slot],
            slot_b: slot == 1,
            exc: issue_exc_i[slot],
            rd: decoded_i[slot].rd,
            flushed: 1'b0
        };
      end
    end
  end

  // Flush events by age
  function automatic logic flush_at(int unsigned age, logic slot_b);
    unique case (age)
      0: return ex_redirect_i || wb_redirect_i;
      1: return wb_redirect_i || (ex_redirect_i && slot_b);
      2: return wb_redirect_i;
      default: return slave_refetch_i || (wb_redirect_i && slot_b);
    endcase
  endfunction

  // Pipelined ops, one record an age
  op_t [PIPE_AGE:1] op_q;
  logic [PIPE_AGE:1][1:0] issued_q;

  // The stages hold while a wfi waits in WB, with nothing behind it
  logic advance;

  assign advance = moving_i && !wfi_wait_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q     <= '0;
      issued_q <= '0;
    end else if (advance) begin
      op_q[1] <= new_op;
      op_q[1].flushed <= flush_at(0, new_op.slot_b);
      for (int unsigned age = 2; age <= PIPE_AGE; age++) begin
        op_q[age] <= op_q[age-1];
        op_q[age].flushed <= op_q[age-1].flushed || flush_at(age - 1, op_q[age-1].slot_b);
      end
      issued_q <= {issued_q[PIPE_AGE-1:1], issue_to_pipe};
    end
  end

  // fdiv.s, fsqrt.s and integer divides
  iter_t iter_q;
  logic  iter_flush;
  logic  iter_live;
  logic  iter_commit;

  always_comb begin
    if (iter_q.age <= AGE_W'(2)) begin
      iter_flush = flush_at(32'(iter_q.age), iter_q.slot_b);
    end else if (iter_q.age < AGE_W'(ITER_AGE)) begin
      iter_flush = wb_redirect_i;
    end else begin
      iter_flush = slave_refetch_i;
    end
  end

  // A slave refetch in the last cycle drops the op unless an interrupt is
  // taken with it, so the back end's commit decides there
  assign iter_live = iter_q.valid && !iter_q.flushed;
  assign iter_commit = moving_i && iter_live && iter_q.age == AGE_W'(ITER_AGE) && iter_retire_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iter_q <= '0;
    end else if (moving_i) begin
      if (issue_iter != '0) begin
        iter_q.valid   <= 1'b1;
        iter_q.float   <= decoded_i[issue_iter[1]].cls == CLASS_FPU_ITER;
        iter_q.pipe    <= issue_pipe[issue_iter[1]];
        iter_q.slot_b  <= issue_iter[1];
        iter_q.rd      <= decoded_i[issue_iter[1]].rd;
        iter_q.flushed <= flush_at(0, issue_iter[1]) || issue_exc_i[issue_iter[1]];
        iter_q.age     <= AGE_W'(1);
      end else if (iter_q.valid) begin
        iter_q.valid   <= iter_q.age != AGE_W'(ITER_AGE);
        iter_q.flushed <= iter_q.flushed || iter_flush;
        iter_q.age     <= iter_q.age + AGE_W'(1);
      end
    end
  end

  // Commit of the pipelined op in WB
  op_t  wb_op;
  logic wb_op_dropped;
  logic wb_op_commit;

  assign wb_op = op_q[PIPE_AGE];
  assign wb_op_dropped = wb_op.flushed || flush_at(PIPE_AGE, wb_op.slot_b);
  assign wb_op_commit = moving_i && wb_op.valid && retire_i[wb_op.pipe];

  always_comb begin
    if (started && rst_ni && moving_i && wb_op.valid) begin
      commits_in_third_cycle : assert (wb_op.exc || wb_op_dropped || retire_i[wb_op.pipe]);
      flushed_op_never_commits :
      assert (!(wb_op.exc || wb_op.flushed)
              || !(retire_i[wb_op.pipe]
                   || (we_i[wb_op.pipe] && !halted_i && !stack_we_i[wb_op.pipe])));
    end
    if (started && rst_ni && wb_op_commit) begin
      commit_writes_rd : assert (we_i[wb_op.pipe] == (wb_op.rd != '0));
      commit_write_address : assert (wb_op.rd == '0 || waddr_i[wb_op.pipe] == wb_op.rd);
      commit_write_data : assert (wb_op.rd == '0 || wdata_i[wb_op.pipe] == fpu_result_i);
      commit_with_fpu_result : assert (fpu_valid_wb_i);
    end
  end

  // Commit of fdiv.s and fsqrt.s
  always_comb begin
    if (started && rst_ni && moving_i && iter_live && iter_q.age == AGE_W'(ITER_AGE)) begin
      iter_commits_in_cycle_18 : assert (iter_flush || iter_retire_i);
    end
    if (started && rst_ni && iter_commit && iter_q.float) begin
      iter_done_in_cycle_18 : assert (iter_done_i);
      iter_writes_rd : assert (we_i[0] == (iter_q.rd != '0));
      iter_write_address : assert (iter_q.rd == '0 || waddr_i[0] == iter_q.rd);
      iter_write_data : assert (iter_q.rd == '0 || wdata_i[0] == iter_result_i);
    end
    if (started && rst_ni && moving_i && iter_live && !iter_flush
        && iter_q.age < AGE_W'(ITER_AGE)) begin
      nothing_issues_behind_iter : assert (issue_i == '0);
    end
  end

  // Writes on a port come from the group three moving cycles back or from a
  // finishing iterative op, and none in a frozen cycle. The stacking
  // sequencer's writes are left out.
  for (genvar pipe = 0; pipe < 2; pipe++) begin : gen_port
    always_comb begin
      if (started && rst_ni && !halted_i && !stack_we_i[pipe]) begin
        write_accounted :
        assert (!we_i[pipe] || (moving_i && (issued_q[PIPE_AGE][pipe]
                || (pipe == 0 && iter_commit))));
      end
    end
  end

  // fflags takes exactly the flags of the ops that commit. A CSR write of
  // fflags or fcsr in WB is left out, and so are debug mode and the fcsr
  // restore of a stacked mret.
  logic       fflags_write;
  fpu_flags_t flags_set;
  fpu_flags_t fflags_expected_q;
  logic       fflags_check_q;

  assign fflags_write = wb_entry_i[0].valid && wb_entry_i[0].dec.cls == CLASS_CSR
      && wb_entry_i[0].dec.csr_write && (wb_entry_i[0].dec.csr_addr == CSR_FFLAGS
                                         || wb_entry_i[0].dec.csr_addr == CSR_FCSR);

  always_comb begin
    flags_set = '0;
    if (wb_op_commit) flags_set = flags_set | fpu_flags_i;
    if (iter_commit && iter_q.float) flags_set = flags_set | iter_flags_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fflags_expected_q <= '0;
      fflags_check_q    <= 1'b0;
    end else begin
      fflags_expected_q <= fflags_i | flags_set;
      fflags_check_q    <= !fflags_write && !halted_i && !fcsr_restore_i;
    end
  end

  always_comb begin
    if (started && rst_ni && fflags_check_q) begin
      fflags_from_commits : assert (fflags_i == fflags_expected_q);
    end
  end

  // Induction helpers: the records against the stages and the units
  for (genvar pipe = 0; pipe < 2; pipe++) begin : gen_helper
    always_comb begin
      if (started && rst_ni) begin
        ex_float_tracked :
        assert (!(ex_entry_i[pipe].valid && ex_entry_i[pipe].dec.cls == CLASS_FPU)
                || (op_q[1].valid && !op_q[1].flushed && op_q[1].pipe == pipe
                    && op_q[1].rd == ex_entry_i[pipe].dec.rd
                    && ex_entry_i[pipe].dec.rd_en == (ex_entry_i[pipe].dec.rd != '0)
                    && op_q[1].slot_b == ex_entry_i[pipe].slot_b
                    && op_q[1].exc == ex_entry_i[pipe].exc.valid));
        mem_float_tracked :
        assert (!(mem_entry_i[pipe].valid && mem_entry_i[pipe].dec.cls == CLASS_FPU)
                || (op_q[2].valid && !op_q[2].flushed && op_q[2].pipe == pipe
                    && op_q[2].rd == mem_entry_i[pipe].dec.rd
                    && mem_entry_i[pipe].dec.rd_en == (mem_entry_i[pipe].dec.rd != '0)
                    && op_q[2].slot_b == mem_entry_i[pipe].slot_b
                    && op_q[2].exc == mem_entry_i[pipe].exc.valid));
        wb_float_tracked :
        assert (!(wb_entry_i[pipe].valid && wb_entry_i[pipe].dec.cls == CLASS_FPU)
                || (op_q[3].valid && !op_q[3].flushed && op_q[3].pipe == pipe
                    && op_q[3].rd == wb_entry_i[pipe].dec.rd
                    && wb_entry_i[pipe].dec.rd_en == (wb_entry_i[pipe].dec.rd != '0)
                    && op_q[3].slot_b == wb_entry_i[pipe].slot_b
                    && op_q[3].exc == wb_entry_i[pipe].exc.valid));
        ex_slot_b_paired :
        assert (!(ex_entry_i[pipe].valid && ex_entry_i[pipe].slot_b)
                || (ex_entry_i[1-pipe].valid && !ex_entry_i[1-pipe].slot_b));
        mem_slot_b_paired :
        assert (!(mem_entry_i[pipe].valid && mem_entry_i[pipe].slot_b)
                || (mem_entry_i[1-pipe].valid && !mem_entry_i[1-pipe].slot_b));
        wb_slot_b_paired :
        assert (!(wb_entry_i[pipe].valid && wb_entry_i[pipe].slot_b)
                || (wb_entry_i[1-pipe].valid && !wb_entry_i[1-pipe].slot_b));
        periph_only_memory_in_mem :
        assert (!(mem_entry_i[pipe].valid && mem_entry_i[pipe].periph)
                || (pipe == 1 && is_mem(mem_entry_i[pipe].dec.cls)));
        periph_only_memory_in_wb :
        assert (!(wb_entry_i[pipe].valid && wb_entry_i[pipe].periph)
                || (pipe == 1 && is_mem(wb_entry_i[pipe].dec.cls)));
        ex_issued : assert (!ex_entry_i[pipe].valid || issued_q[1][pipe]);
        mem_issued : assert (!mem_entry_i[pipe].valid || issued_q[2][pipe]);
        // A stacked mret stays in WB while its frame is read
        wb_issued : assert (!wb_entry_i[pipe].valid || issued_q[3][pipe] || stack_restore_i);
        ex_iter_tracked :
        assert (!(ex_entry_i[pipe].valid && is_iterative(ex_entry_i[pipe].dec.cls))
                || (iter_live && iter_q.age == AGE_W'(1) && iter_q.pipe == pipe
                    && iter_q.rd == ex_entry_i[pipe].dec.rd
                    && iter_q.slot_b == ex_entry_i[pipe].slot_b
                    && iter_q.float == (ex_entry_i[pipe].dec.cls == CLASS_FPU_ITER)
                    && ex_entry_i[pipe].dec.rd_en == (ex_entry_i[pipe].dec.rd != '0)));
        mem_iter_tracked :
        assert (!(mem_entry_i[pipe].valid && is_iterative(mem_entry_i[pipe].dec.cls))
                || (iter_live && iter_q.age == AGE_W'(2) && iter_q.pipe == pipe
                    && iter_q.rd == mem_entry_i[pipe].dec.rd
                    && iter_q.slot_b == mem_entry_i[pipe].slot_b
                    && iter_q.float == (mem_entry_i[pipe].dec.cls == CLASS_FPU_ITER)
                    && mem_entry_i[pipe].dec.rd_en == (mem_entry_i[pipe].dec.rd != '0)));
        wb_iter_tracked :
        assert (!(wb_entry_i[pipe].valid && is_iterative(wb_entry_i[pipe].dec.cls))
                || (iter_live && iter_q.age == AGE_W'(3) && iter_q.pipe == pipe
                    && iter_q.rd == wb_entry_i[pipe].dec.rd
                    && iter_q.slot_b == wb_entry_i[pipe].slot_b
                    && iter_q.float == (wb_entry_i[pipe].dec.cls == CLASS_FPU_ITER)
                    && wb_entry_i[pipe].dec.rd_en == (wb_entry_i[pipe].dec.rd != '0)));
      end
    end
  end

  always_comb begin
    if (started && rst_ni) begin
      live_op_in_ex :
      assert (!op_q[1].valid || op_q[1].flushed || (ex_entry_i[op_q[1].pipe].valid
              && ex_entry_i[op_q[1].pipe].dec.cls == CLASS_FPU));
      live_op_in_mem :
      assert (!op_q[2].valid || op_q[2].flushed || (mem_entry_i[op_q[2].pipe].valid
              && mem_entry_i[op_q[2].pipe].dec.cls == CLASS_FPU));
      live_op_in_wb :
      assert (!op_q[3].valid || op_q[3].flushed || (wb_entry_i[op_q[3].pipe].valid
              && wb_entry_i[op_q[3].pipe].dec.cls == CLASS_FPU));
      flushed_op_gone :
      assert ((!op_q[1].valid || !op_q[1].flushed || !ex_entry_i[op_q[1].pipe].valid)
              && (!op_q[2].valid || !op_q[2].flushed || !mem_entry_i[op_q[2].pipe].valid)
              && (!op_q[3].valid || !op_q[3].flushed || !wb_entry_i[op_q[3].pipe].valid
                  || stack_restore_i));
      live_ops_in_fpu :
      assert ((!op_q[2].valid || op_q[2].flushed || op_q[2].exc || fpu_valid_mem_i)
              && (!op_q[3].valid || op_q[3].flushed || op_q[3].exc || fpu_valid_wb_i));
      waiting_iter_tracked :
      assert (!div_entry_i.valid || (iter_live && iter_q.age > AGE_W'(PIPE_AGE)
              && iter_q.rd == div_entry_i.dec.rd
              && div_entry_i.dec.rd_en == (div_entry_i.dec.rd != '0)
              && iter_q.float == (div_entry_i.dec.cls == CLASS_FPU_ITER)));
      nothing_in_flight_during_wfi :
      assert (!wfi_wait_i || !((op_q[1].valid && !op_q[1].flushed)
                               || (op_q[2].valid && !op_q[2].flushed)
                               || (op_q[3].valid && !op_q[3].flushed) || iter_live));
      no_op_behind_iter :
      assert (!iter_live || ((!op_q[1].valid || iter_q.age <= AGE_W'(1))
                             && (!op_q[2].valid || iter_q.age <= AGE_W'(2))
                             && (!op_q[3].valid || iter_q.age <= AGE_W'(3))));
      live_iter_in_stage :
      assert (!iter_live
              || (iter_q.age == AGE_W'(1) && ex_entry_i[iter_q.pipe].valid
                  && is_iterative(ex_entry_i[iter_q.pipe].dec.cls))
              || (iter_q.age == AGE_W'(2) && mem_entry_i[iter_q.pipe].valid
                  && is_iterative(mem_entry_i[iter_q.pipe].dec.cls))
              || (iter_q.age == AGE_W'(3) && wb_entry_i[iter_q.pipe].valid
                  && is_iterative(wb_entry_i[iter_q.pipe].dec.cls))
              || iter_q.age > AGE_W'(PIPE_AGE));
      live_iter_waits :
      assert (!(iter_live && iter_q.age > AGE_W'(PIPE_AGE)) || div_entry_i.valid);
      iter_age_in_range : assert (!iter_q.valid || (iter_q.age != '0
                                  && iter_q.age <= AGE_W'(ITER_AGE)));
      float_iter_count :
      assert (!(iter_live && iter_q.float && iter_q.age >= AGE_W'(2)
                && iter_q.age < AGE_W'(ITER_AGE))
              || (iter_state_i == ITER_STEP && iter_count_i == 4'(iter_q.age - AGE_W'(2))));
      float_iter_done :
      assert (!(iter_live && iter_q.float && iter_q.age == AGE_W'(ITER_AGE))
              || iter_state_i == ITER_DONE);
      divide_count :
      assert (!(iter_live && !iter_q.float && iter_q.age >= AGE_W'(2)
                && iter_q.age < AGE_W'(ITER_AGE))
              || (div_state_i == ITER_STEP && div_count_i == 4'(iter_q.age - AGE_W'(2))));
      divide_done :
      assert (!(iter_live && !iter_q.float && iter_q.age == AGE_W'(ITER_AGE))
              || div_state_i == ITER_DONE);
    end
  end

  // Reachability
  always_ff @(posedge clk_i) begin
    if (started && rst_ni) begin
      cover_commit : cover (wb_op_commit && wb_op.rd != '0 && fpu_flags_i != '0);
      cover_commit_slot_b : cover (wb_op_commit && wb_op.slot_b);
      cover_flushed : cover (moving_i && wb_op.valid && wb_op.flushed);
      cover_iter_commit : cover (iter_commit && iter_q.float && iter_q.rd != '0);
    end
  end

endmodule
