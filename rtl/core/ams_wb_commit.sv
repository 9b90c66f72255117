// Commit and trap logic of WB. The older instruction of the stage commits
// unless it carries an exception, the younger one commits when the older did
// and it has none of its own, and the first exception in program order is
// taken as a trap. An interrupt taken in the same cycle wins over that
// exception, and an mret may chain into the next handler. Traps, interrupt
// entries, mret, fence.i, wfi, stores into ITCM, refetching CSR writes and
// slave writes into ITCM give a WB redirect, and a divide, fdiv.s or fsqrt.s
// that finishes commits alone through pipe 0's port. Every committing float
// op hands its flags to fflags in its commit cycle. Debug entry is taken here too, from a
// halt request, the end of a step, an ebreak or a breakpoint comparator, and
// so is the resume that leaves debug mode. A stacked mret waits here while
// its frame is read, and the frame fault of a stacked entry is taken here.
module ams_wb_commit
  import ams_pkg::*;
  import ams_backend_pkg::*;
  import ams_fpu_pkg::*;
(
    input logic hold_i,
    input logic [31:0] cycle_i,
    input pipe_entry_t [1:0] wb_i,
    input logic [1:0] wb_btic_hit_i,  // the transfer hit the BTIC
    input logic [1:0][31:0] wb_next_pc_i,  // pc after the instruction in program flow
    input logic wb_itcm_store_i,  // pipe 1 holds a store into ITCM
    input logic slave_refetch_i,  // a slave write into ITCM was seen
    input logic refetch_after_i,  // the same, behind a peripheral access that commits now
    input logic [31:0] commit_pc_i,  // pc after the last commit
    input logic [31:0] mul_result_i,
    input logic [31:0] fpu_result_i,
    input fpu_flags_t fpu_flags_i,
    input fpu_flags_t fpu_iter_flags_i,
    output fpu_flags_t fflags_set_o,
    // Only the commit fields of the waiting divide are read
    /* verilator lint_off UNUSEDSIGNAL */
    input pipe_entry_t div_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic div_done_i,
    input logic [31:0] div_result_i,
    input logic [1:0] ecc_corrected_i,
    // Interrupt controller and the enables from the CSR file
    input logic irq_req_i,
    input logic irq_chain_i,
    input logic [31:0] irq_vector_i,
    input logic irq_wake_i,
    input logic irq_csr_hit_i,
    input logic irq_enabled_i,
    input logic mret_irq_enabled_i,
    output logic irq_take_o,
    output logic irq_chain_take_o,
    output logic irq_exception_o,
    output logic irq_slot_hold_o,  // a take or chain is due, whether or not the cycle is frozen
    output logic wfi_wait_o,
    input logic irq_entry_busy_i,  // from an interrupt take to its handler's issue
    // Register stacking
    input logic stack_enable_i,  // mstack.EN
    input logic stack_frame_i,  // mstack.FRAME: an mret reads a frame
    input logic stack_busy_i,  // a stacked mret reads its frame
    input logic stack_redirect_i,  // its return fetch starts
    input logic [31:0] stack_target_i,  // the frame's mepc
    input logic stack_commit_i,  // its last doubleword is in
    input logic stack_read_fault_i,
    input logic [31:0] stack_read_fault_tval_i,
    input logic stack_read_fault_ecc_i,
    input logic stack_entry_fault_i,  // frame fault of a stacked entry, due
    output logic stack_mret_start_o,
    output logic stack_mret_wait_o,  // the stacked mret stays in WB
    output logic stack_chain_ready_o,  // the mret in WB chains if it commits
    output logic stack_entry_fault_o,  // the frame fault is taken
    // Debug
    input logic debug_halt_pending_i,
    input logic [2:0] debug_halt_cause_i,
    input logic debug_resume_ready_i,
    input logic [31:0] debug_dpc_i,
    input logic debug_ebreakm_i,
    input logic debug_ebreaku_i,
    input logic debug_irq_block_i,
    output logic debug_enter_o,
    output logic [2:0] debug_cause_o,
    output logic debug_resume_o,
    // CSR file
    output logic csr_valid_o,
    output csr_op_e csr_op_o,
    output logic [11:0] csr_addr_o,
    output logic [31:0] csr_operand_o,
    output logic csr_write_o,
    input logic [31:0] csr_rdata_i,
    input logic csr_illegal_i,
    input logic csr_refetch_i,
    output logic trap_o,
    output logic trap_interrupt_o,
    output logic [4:0] trap_cause_o,
    output logic [31:0] trap_epc_o,
    output logic [31:0] trap_tval_o,
    output logic mret_o,
    input logic [31:0] mtvec_i,
    input logic [31:0] mepc_i,
    input priv_e priv_i,
    output logic [1:0] retire_cnt_o,
    output perf_events_t events_o,
    // Register file
    output logic [1:0] we_o,
    output logic [1:0][4:0] waddr_o,
    output logic [1:0][31:0] wdata_o,
    // Redirect and flush
    output logic redirect_o,
    output logic redirect_irq_o,  // the target is a vector table entry
    output logic [31:0] redirect_target_o,
    output logic commit_pc_we_o,
    output logic [31:0] commit_pc_o,
    output logic btic_commit_o,  // a transfer that missed the BTIC commits
    output logic btic_flush_o,
    output logic div_wait_o,
    output logic div_flush_o,
    output logic ecc_uncorrectable_o,
    output commit_trace_t commit_trace_o
);

  logic         [ 1:0]       exc_valid;
  exc_t         [ 1:0]       exc;
  logic         [ 1:0]       is_div;
  logic                      older_pipe;
  logic                      younger_pipe;
  logic                      lane1_present;
  logic         [ 1:0]       pipe_stop;
  logic         [ 1:0]       pipe_debug;
  logic         [ 1:0]       pipe_trap;
  logic                      halt_ready;
  logic                      halt;
  logic                      debug_stop;
  logic                      debug_flush;
  logic                      resume;
  logic         [ 1:0]       pipe_retire;
  logic                      div_commit;
  logic         [ 1:0][31:0] pipe_wdata;
  commit_lane_t [ 1:0]       pipe_lane;
  commit_lane_t              div_lane;
  logic         [ 3:0]       store_strobe;
  logic         [31:0]       store_data;
  logic                      lane0_mret;
  logic                      lane0_refetch;
  logic         [31:0]       lane0_next_pc;
  logic         [ 1:0]       retire_count;
  logic         [ 1:0]       ex_redirect_count;
  logic                      hold;
  logic                      store_refetch;
  logic                      store_older;
  logic         [ 1:0]       taken_miss;
  logic         [ 1:0]       counted_miss;
  logic                      exc_trap;
  logic                      mret_in_wb;
  logic                      wfi_in_wb;
  logic                      irq_csr_write_in_wb;
  logic                      take_ready;
  logic                      chain_ready;
  logic                      take;
  logic                      chain;
  logic                      wfi_commit;
  logic         [ 1:0]       pipe_retire_raw;
  logic                      lane0_mret_raw;
  logic                      stack_wait;
  logic                      stack_fault_now;
  logic                      entry_fault;

  // A slave write makes WB refetch everything that has not committed. An
  // interrupt taken in that cycle wins, and WB commits as at any take, so a
  // waiting wfi still commits and mepc points past it.
  assign hold = hold_i || (slave_refetch_i && !take) || stack_entry_fault_i;

  // The frame fault of a stacked entry replaces the commit of WB, and wins
  // over a slave refetch and a halt in its cycle
  assign entry_fault = stack_entry_fault_i && !hold_i;
  assign stack_entry_fault_o = entry_fault;

  // A read fault of a stacked mret is the mret's own load access fault
  assign stack_fault_now = stack_read_fault_i && !chain_ready;

  // CSR access, pipe 0 only because CSR instructions issue alone
  assign csr_valid_o = !hold && wb_i[0].valid && (wb_i[0].dec.cls == CLASS_CSR) &&
      !wb_i[0].exc.valid;
  assign csr_op_o = wb_i[0].dec.csr_op;
  assign csr_addr_o = wb_i[0].dec.csr_addr;
  assign csr_operand_o = wb_i[0].operand;
  assign csr_write_o = wb_i[0].dec.csr_write;

  // Exceptions found in WB: CSR access, ecall, ebreak, mret and wfi
  for (genvar pipe = 0; pipe < 2; pipe++) begin : gen_exc
    always_comb begin
      exc[pipe] = wb_i[pipe].exc;
      if (!wb_i[pipe].exc.valid) begin
        if ((pipe == 0) && (wb_i[pipe].dec.cls == CLASS_CSR) && csr_illegal_i) begin
          exc[pipe] = '{
              valid: 1'b1,
              cause: EXC_ILLEGAL,
              tval: wb_i[pipe].instr,
              ecc: 1'b0,
              debug: 1'b0
          };
        end else if (wb_i[pipe].dec.cls == CLASS_SYSTEM) begin
          unique case (wb_i[pipe].dec.sys_op)
            SYS_ECALL: begin
              exc[pipe] = '{
                  valid: 1'b1,
                  cause: (priv_i == PRIV_U) ? EXC_ECALL_U : EXC_ECALL_M,
                  tval: 32'd0,
                  ecc: 1'b0,
                  debug: 1'b0
              };
            end
            SYS_EBREAK: begin
              if (((priv_i == PRIV_M) && debug_ebreakm_i) || ((priv_i == PRIV_U) && debug_ebreaku_i))
              begin
                exc[pipe] = '{
                    valid: 1'b1,
                    cause: 5'(DEBUG_CAUSE_EBREAK),
                    tval: 32'd0,
                    ecc: 1'b0,
                    debug: 1'b1
                };
              end else begin
                exc[pipe] = '{
                    valid: 1'b1,
                    cause: EXC_BREAKPOINT,
                    tval: wb_i[pipe].pc,
                    ecc: 1'b0,
                    debug: 1'b0
                };
              end
            end
            default: begin
              // mret and wfi are illegal in U-mode
              if (priv_i == PRIV_U) begin
                exc[pipe] = '{
                    valid: 1'b1,
                    cause: EXC_ILLEGAL,
                    tval: wb_i[pipe].instr,
                    ecc: 1'b0,
                    debug: 1'b0
                };
              end
            end
          endcase
        end
      end
      if ((pipe == 0) && stack_fault_now) begin
        exc[pipe] = '{
            valid: 1'b1,
            cause: EXC_LOAD_ACCESS,
            tval: stack_read_fault_tval_i,
            ecc: stack_read_fault_ecc_i,
            debug: 1'b0
        };
      end
      exc_valid[pipe] = wb_i[pipe].valid && exc[pipe].valid;
      is_div[pipe] = is_iterative(wb_i[pipe].dec.cls);
    end
  end

  // Program order of the two pipes
  assign older_pipe = wb_i[1].valid && !wb_i[1].slot_b;
  assign younger_pipe = !older_pipe;
  assign lane1_present = wb_i[younger_pipe].valid && wb_i[younger_pipe].slot_b;

  // Interrupt decision. It looks at flops only and never at the freeze, so
  // that the slot counter can hold off a slot in the take cycle itself.
  assign mret_in_wb = wb_i[0].valid && !wb_i[0].exc.valid && (priv_i != PRIV_U)
      && (wb_i[0].dec.cls == CLASS_SYSTEM) && (wb_i[0].dec.sys_op == SYS_MRET);
  assign wfi_in_wb = wb_i[0].valid && !wb_i[0].exc.valid && (priv_i != PRIV_U)
      && (wb_i[0].dec.cls == CLASS_SYSTEM) && (wb_i[0].dec.sys_op == SYS_WFI);
  assign irq_csr_write_in_wb = wb_i[0].valid && !wb_i[0].exc.valid && (priv_i == PRIV_M)
      && (wb_i[0].dec.cls == CLASS_CSR) && wb_i[0].dec.csr_write
      && (wb_i[0].dec.csr_addr[11:5] == CSR_MIRQEN0[11:5]) && irq_csr_hit_i;

  // A halt request comes before interrupts. It waits for an mret to commit,
  // so that dcsr.prv gets the privilege the mret returns to, and for an
  // interrupt entry to reach its handler.
  assign halt_ready = debug_halt_pending_i && !mret_in_wb && !irq_entry_busy_i;
  assign halt = halt_ready && !hold;

  // An mret or a controller write that commits keeps the take out of its cycle
  // With stacking enabled an mret without a frame never chains, so that no
  // handler runs on without a frame to return through
  assign take_ready = irq_req_i && irq_enabled_i && !mret_in_wb && !irq_csr_write_in_wb
      && !debug_irq_block_i && !halt_ready && !stack_entry_fault_i;
  assign chain_ready = mret_in_wb && mret_irq_enabled_i && irq_chain_i && !debug_irq_block_i
      && !(stack_enable_i && !stack_frame_i);
  assign take = take_ready && !hold_i;
  assign irq_slot_hold_o = take_ready || chain_ready || (mret_in_wb && stack_frame_i);

  // wfi waits for a wake, except in a step, behind a halt or in a slave refetch
  assign wfi_wait_o = wfi_in_wb && !irq_wake_i && !take_ready && !halt_ready && !debug_irq_block_i
      && !slave_refetch_i;
  assign wfi_commit = wfi_in_wb && !wfi_wait_o;

  // A store into ITCM is found only after it issued, so a partner may have
  // joined it. The store redirects to the instruction after it, so that
  // partner is dropped here and fetched again.
  assign store_older = older_pipe && lane1_present;

  always_comb begin
    pipe_stop       = '0;
    pipe_retire_raw = '0;
    if (!hold && wb_i[older_pipe].valid) begin
      if (exc_valid[older_pipe]) begin
        pipe_stop[older_pipe] = 1'b1;
      end else begin
        pipe_retire_raw[older_pipe] = !is_div[older_pipe] && !(wfi_in_wb && !wfi_commit);
        if (lane1_present) begin
          if (exc_valid[younger_pipe]) begin
            pipe_stop[younger_pipe] = 1'b1;
          end else begin
            pipe_retire_raw[younger_pipe] = !is_div[younger_pipe];
          end
        end
      end
    end
    if (pipe_retire_raw[1] && wb_itcm_store_i && store_older) begin
      pipe_retire_raw[0] = 1'b0;
      pipe_stop[0]       = 1'b0;
    end
  end

  // A stacked mret that does not chain stays in WB from its first cycle until
  // its last doubleword is in. The first cycle flushes everything younger.
  assign lane0_mret_raw = pipe_retire_raw[0] && (wb_i[0].dec.cls == CLASS_SYSTEM) &&
      (wb_i[0].dec.sys_op == SYS_MRET);
  assign stack_wait = lane0_mret_raw && stack_frame_i && !chain_ready && !stack_commit_i;
  assign stack_mret_start_o = stack_wait && !stack_busy_i;
  assign stack_mret_wait_o = stack_wait;
  assign stack_chain_ready_o = chain_ready;
  assign pipe_retire = {pipe_retire_raw[1], pipe_retire_raw[0] && !stack_wait};

  // The interrupt wins over the exception, which then does not commit, and
  // so does a halt. An ebreak or a breakpoint that enters debug mode stops
  // like an exception but does not trap.
  for (genvar pipe = 0; pipe < 2; pipe++) begin : gen_debug_stop
    assign pipe_debug[pipe] = pipe_stop[pipe] && exc[pipe].debug;
  end

  assign debug_stop = (pipe_debug != '0) && !take;
  assign pipe_trap = (take || halt) ? '0 : (pipe_stop & ~pipe_debug);
  assign exc_trap = pipe_trap != '0;

  // Debug entry saves the pc after this cycle's commits in dpc. The stopping
  // instruction's own cause outranks the halt request and the step.
  assign debug_enter_o = halt || debug_stop;
  assign debug_flush = debug_enter_o;

  always_comb begin
    debug_cause_o = debug_halt_cause_i;
    if (debug_stop) begin
      debug_cause_o = pipe_debug[1] ? exc[1].cause[2:0] : exc[0].cause[2:0];
    end
  end

  assign resume = debug_resume_ready_i && !hold;
  assign debug_resume_o = resume;
  assign store_refetch = pipe_retire[1] && wb_itcm_store_i;

  // A divide in WB waits for the divider unless an older trap flushes it
  always_comb begin
    div_wait_o  = 1'b0;
    div_flush_o = 1'b0;
    for (int unsigned pipe = 0; pipe < 2; pipe++) begin
      if (entry_fault && wb_i[pipe].valid && is_div[pipe]) begin
        div_flush_o = 1'b1;
      end else if (!hold && wb_i[pipe].valid && is_div[pipe]) begin
        if (take || debug_flush || refetch_after_i) begin
          div_flush_o = 1'b1;
        end else if (store_older && pipe_retire[1] && wb_itcm_store_i && pipe == 0) begin
          div_flush_o = 1'b1;
        end else if ((pipe_trap != '0) && !pipe_trap[pipe]) begin
          div_flush_o = (pipe == 32'(younger_pipe));
          div_wait_o  = (pipe == 32'(older_pipe));
        end else begin
          div_wait_o = 1'b1;
        end
      end
    end
  end

  assign div_commit = !hold && div_done_i && div_entry_i.valid;

  // Trap. An interrupt saves the pc of the next instruction that did not
  // commit, which is the pc after this cycle's commits.
  always_comb begin
    trap_o              = exc_trap || take;
    trap_interrupt_o    = take || chain;
    trap_cause_o        = pipe_trap[1] ? exc[1].cause : exc[0].cause;
    trap_epc_o          = pipe_trap[1] ? wb_i[1].pc : wb_i[0].pc;
    trap_tval_o         = pipe_trap[1] ? exc[1].tval : exc[0].tval;
    ecc_uncorrectable_o = (pipe_trap[0] && exc[0].ecc) || (pipe_trap[1] && exc[1].ecc);
    if (take || chain) begin
      trap_cause_o = IRQ_CAUSE_EXTERNAL;
      trap_epc_o   = commit_pc_o;
      trap_tval_o  = 32'd0;
    end
  end

  assign irq_take_o = take;
  assign irq_chain_take_o = chain;
  assign irq_exception_o = exc_trap;

  // mret, fence.i and refetching CSR writes, all in pipe 0
  assign lane0_mret = pipe_retire[0] && (wb_i[0].dec.cls == CLASS_SYSTEM) &&
      (wb_i[0].dec.sys_op == SYS_MRET);
  assign lane0_refetch = pipe_retire[0] && ((wb_i[0].dec.cls == CLASS_FENCE_I) ||
      ((wb_i[0].dec.cls == CLASS_CSR) && csr_refetch_i) || wfi_commit);
  assign lane0_next_pc = wb_i[0].pc + instr_length(wb_i[0].dec.compressed);
  assign mret_o = lane0_mret;
  assign chain = lane0_mret && chain_ready;

  always_comb begin
    redirect_o = trap_o || (lane0_mret && !stack_commit_i) || lane0_refetch || store_refetch
               || (slave_refetch_i && !hold_i) || debug_enter_o || resume
               || refetch_after_i || stack_mret_start_o || stack_redirect_i || entry_fault;
    redirect_irq_o = take || chain;
    if (take || chain) begin
      redirect_target_o = irq_vector_i;
    end else if (entry_fault) begin
      redirect_target_o = mtvec_i;
    end else if (debug_enter_o) begin
      redirect_target_o = commit_pc_o;
    end else if (resume) begin
      redirect_target_o = debug_dpc_i;
    end else if (exc_trap) begin
      redirect_target_o = mtvec_i;
    end else if (lane0_mret) begin
      redirect_target_o = mepc_i;
    end else if (stack_redirect_i) begin
      redirect_target_o = stack_target_i;
    end else if (stack_mret_start_o) begin
      redirect_target_o = lane0_next_pc;
    end else if (store_refetch) begin
      redirect_target_o = wb_i[1].pc + instr_length(wb_i[1].dec.compressed);
    end else if (lane0_refetch) begin
      redirect_target_o = lane0_next_pc;
    end else if (refetch_after_i) begin
      redirect_target_o = commit_pc_o;
    end else begin
      redirect_target_o = commit_pc_i;
    end
  end

  // Next pc after this cycle's commits, for a later slave refetch. A divide
  // that waits has not committed, and the pc before it already points at it.
  always_comb begin
    commit_pc_we_o = (!hold && (exc_trap || div_commit || pipe_retire != '0 || resume))
        || entry_fault;
    commit_pc_o = commit_pc_i;
    if (entry_fault) begin
      commit_pc_o = mtvec_i;
    end else if (resume) begin
      commit_pc_o = debug_dpc_i;
    end else if (div_commit) begin
      commit_pc_o = div_entry_i.pc + 32'd4;
    end else if (exc_trap) begin
      commit_pc_o = mtvec_i;
    end else if (lane0_mret && stack_commit_i) begin
      commit_pc_o = stack_target_i;
    end else if (lane0_mret) begin
      commit_pc_o = mepc_i;
    end else if (pipe_retire[younger_pipe] && lane1_present) begin
      commit_pc_o = wb_next_pc_i[younger_pipe];
    end else if (pipe_retire[older_pipe]) begin
      commit_pc_o = wb_next_pc_i[older_pipe];
    end
  end

  // BTIC: fills follow committed predicted-taken transfers that were taken
  for (genvar pipe = 0; pipe < 2; pipe++) begin : gen_taken_miss
    assign taken_miss[pipe] = pipe_retire[pipe] && wb_i[pipe].pred_taken
                            && !wb_i[pipe].ex_redirect && !wb_btic_hit_i[pipe];
  end

  // A hit that waited in WB through a slave write's flush counts as a miss,
  // as the table is empty by its commit. No fill notice goes out for it.
  for (genvar pipe = 0; pipe < 2; pipe++) begin : gen_counted_miss
    assign counted_miss[pipe] = pipe_retire[pipe] && wb_i[pipe].pred_taken
                              && !wb_i[pipe].ex_redirect
                              && (!wb_btic_hit_i[pipe] || refetch_after_i);
  end

  assign btic_commit_o = |taken_miss;
  assign btic_flush_o  = store_refetch || (pipe_retire[0] && (wb_i[0].dec.cls == CLASS_FENCE_I));

  // Register write, the divider through pipe 0's port
  for (genvar pipe = 0; pipe < 2; pipe++) begin : gen_write
    always_comb begin
      unique case (wb_i[pipe].dec.cls)
        CLASS_MUL: pipe_wdata[pipe] = mul_result_i;
        CLASS_FPU: pipe_wdata[pipe] = fpu_result_i;
        CLASS_CSR: pipe_wdata[pipe] = csr_rdata_i;
        default:   pipe_wdata[pipe] = wb_i[pipe].result;
      endcase
    end
  end

  always_comb begin
    we_o[0]    = pipe_retire[0] && wb_i[0].dec.rd_en;
    waddr_o[0] = wb_i[0].dec.rd;
    wdata_o[0] = pipe_wdata[0];
    if (div_commit) begin
      we_o[0]    = div_entry_i.dec.rd_en;
      waddr_o[0] = div_entry_i.dec.rd;
      wdata_o[0] = div_result_i;
    end
    we_o[1]    = pipe_retire[1] && wb_i[1].dec.rd_en;
    waddr_o[1] = wb_i[1].dec.rd;
    wdata_o[1] = pipe_wdata[1];
  end

  // Float flags. A pair holds one float op at most, and a finishing fdiv.s
  // or fsqrt.s finds WB empty.
  always_comb begin
    fflags_set_o = '0;
    for (int unsigned pipe = 0; pipe < 2; pipe++) begin
      if (pipe_retire[pipe] && (wb_i[pipe].dec.cls == CLASS_FPU)) begin
        fflags_set_o = fflags_set_o | fpu_flags_i;
      end
    end
    if (div_commit && (div_entry_i.dec.cls == CLASS_FPU_ITER)) begin
      fflags_set_o = fflags_set_o | fpu_iter_flags_i;
    end
  end

  // Counters
  assign retire_count = 2'(pipe_retire[0]) + 2'(pipe_retire[1]) + 2'(div_commit);
  assign ex_redirect_count = 2'(pipe_retire[0] && wb_i[0].ex_redirect) +
      2'(pipe_retire[1] && wb_i[1].ex_redirect);
  assign retire_cnt_o = retire_count;

  always_comb begin
    events_o               = '0;
    events_o.btic_miss     = |counted_miss;
    events_o.ex_redirect   = ex_redirect_count;
    events_o.ecc_corrected = hold_i ? 2'd0 : ecc_corrected_i;
  end

  // Store data in the byte lanes of its aligned word
  always_comb begin
    unique case (wb_i[1].dec.mem_size)
      SIZE_BYTE: store_strobe = 4'b0001 << wb_i[1].mem_addr[1:0];
      SIZE_HALF: store_strobe = 4'b0011 << wb_i[1].mem_addr[1:0];
      default:   store_strobe = 4'b1111;
    endcase
    store_data = wb_i[1].store_data << {wb_i[1].mem_addr[1:0], 3'b000};
    for (int unsigned byte_index = 0; byte_index < 4; byte_index++) begin
      if (!store_strobe[byte_index]) begin
        store_data[8*byte_index+:8] = 8'h00;
      end
    end
  end

  // Trace lanes
  for (genvar pipe = 0; pipe < 2; pipe++) begin : gen_lane
    always_comb begin
      pipe_lane[pipe]            = '0;
      pipe_lane[pipe].valid      = pipe_retire[pipe] || pipe_trap[pipe];
      pipe_lane[pipe].pc         = wb_i[pipe].pc;
      pipe_lane[pipe].instr      = wb_i[pipe].instr;
      pipe_lane[pipe].rd_we      = we_o[pipe] && !(pipe == 0 && div_commit);
      pipe_lane[pipe].rd         = wb_i[pipe].dec.rd;
      pipe_lane[pipe].rd_wdata   = pipe_wdata[pipe];
      pipe_lane[pipe].trap       = pipe_trap[pipe];
      pipe_lane[pipe].trap_cause = 32'(exc[pipe].cause);
      pipe_lane[pipe].trap_tval  = pipe_trap[pipe] ? exc[pipe].tval : 32'd0;
      if ((pipe == 1) && pipe_retire[pipe] && (wb_i[pipe].dec.cls == CLASS_STORE)) begin
        pipe_lane[pipe].mem_we    = 1'b1;
        pipe_lane[pipe].mem_addr  = wb_i[pipe].mem_addr;
        pipe_lane[pipe].mem_strb  = store_strobe;
        pipe_lane[pipe].mem_wdata = store_data;
      end
      if (!pipe_trap[pipe]) begin
        pipe_lane[pipe].trap_cause = 32'd0;
      end
    end
  end

  always_comb begin
    div_lane          = '0;
    div_lane.valid    = div_commit;
    div_lane.pc       = div_entry_i.pc;
    div_lane.instr    = div_entry_i.instr;
    div_lane.rd_we    = div_entry_i.dec.rd_en;
    div_lane.rd       = div_entry_i.dec.rd;
    div_lane.rd_wdata = div_result_i;
  end

  always_comb begin
    commit_trace_o       = '0;
    commit_trace_o.cycle = cycle_i;
    if (div_commit) begin
      commit_trace_o.lane0 = div_lane;
    end else begin
      commit_trace_o.lane0 = pipe_lane[older_pipe];
      if (lane1_present) begin
        commit_trace_o.lane1 = pipe_lane[younger_pipe];
      end
    end
  end

endmodule
