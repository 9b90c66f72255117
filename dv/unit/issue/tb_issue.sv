// Issue control against a model written from the timing rules
module tb_issue;
  import ams_pkg::*;
  import ams_fpu_pkg::*;

  localparam int unsigned NUM_CYCLES = 40000;
  localparam int unsigned NUM_HAZARD_REGS = 8;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               hold;
  logic               run;
  fetch_instr_t [1:0] fetch_instr;
  decoded_t     [1:0] decoded;
  logic               redirect_valid;
  logic               div_busy;
  logic               ex_itcm_load;
  logic               ex_itcm_store;
  logic               ex_redirect;
  logic               wb_redirect;
  logic         [1:0] dynamic_rm;
  logic               frm_write_busy;
  logic               mem_hold;
  logic         [1:0] issue;
  logic               slot_a_pipe1;
  logic               frozen;
  logic               released;

  ams_issue u_issue (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .hold_i          (hold),
      .run_i           (run),
      .fetch_instr_i   (fetch_instr),
      .decoded_i       (decoded),
      .redirect_valid_i(redirect_valid),
      .div_busy_i      (div_busy),
      .ex_itcm_load_i  (ex_itcm_load),
      .ex_itcm_store_i (ex_itcm_store),
      .ex_redirect_i   (ex_redirect),
      .wb_redirect_i   (wb_redirect),
      .dynamic_rm_i    (dynamic_rm),
      .frm_write_busy_i(frm_write_busy),
      .mem_hold_i      (mem_hold),
      .issue_o         (issue),
      .slot_a_pipe1_o  (slot_a_pipe1),
      .frozen_o        (frozen),
      .released_o      (released)
  );

  always #5 clk = ~clk;

  // Model state, in cycles counted from the first running cycle. Slot
  // cycles (hold) are not counted, because nothing changes in them.
  int cycle;
  int ready_at             [NUM_REGS];
  int last_store;
  bit frozen_cycle         [int];
  int anchor;
  int anchor_k;
  int frm_write_until;
  int errors;

  // Stimulus and outcome counts
  int count_pairs;
  int count_singles;
  int count_release_waits;
  int count_frozen;
  int count_operand_stalls;
  int count_store_stalls;
  int count_holds;
  int count_float_pairs;
  int count_float_splits;
  int count_rm_holds;
  int count_rs3_stalls;
  int count_mem_holds;

  function automatic decoded_t random_decode();
    decoded_t     result;
    instr_class_e cls;
    int           pick;
    result = '0;
    pick   = $urandom_range(0, 119);
    if (pick < 35) cls = CLASS_ALU;
    else if (pick < 45) cls = CLASS_LOAD;
    else if (pick < 53) cls = CLASS_STORE;
    else if (pick < 63) cls = CLASS_BRANCH;
    else if (pick < 67) cls = CLASS_JAL;
    else if (pick < 70) cls = CLASS_JALR;
    else if (pick < 77) cls = CLASS_MUL;
    else if (pick < 80) cls = CLASS_DIV;
    else if (pick < 85) cls = CLASS_CSR;
    else if (pick < 88) cls = CLASS_SYSTEM;
    else if (pick < 90) cls = CLASS_FENCE;
    else if (pick < 91) cls = CLASS_FENCE_I;
    else if (pick < 93) cls = CLASS_ILLEGAL;
    else if (pick < 100) cls = CLASS_ALU;
    else if (pick < 114) cls = CLASS_FPU;
    else cls = CLASS_FPU_ITER;
    result.cls = cls;
    result.rs1 = REG_AW'($urandom_range(0, NUM_HAZARD_REGS - 1));
    result.rs2 = REG_AW'($urandom_range(0, NUM_HAZARD_REGS - 1));
    result.rd  = REG_AW'($urandom_range(0, NUM_HAZARD_REGS - 1));
    unique case (cls)
      CLASS_ALU, CLASS_LOAD, CLASS_JALR, CLASS_CSR: begin
        result.rs1_en = 1'b1;
        result.rs2_en = (cls == CLASS_ALU) && ($urandom_range(0, 1) != 0);
        result.rd_en  = result.rd != '0;
      end
      CLASS_MUL, CLASS_DIV: begin
        result.rs1_en = 1'b1;
        result.rs2_en = 1'b1;
        result.rd_en  = result.rd != '0;
      end
      CLASS_STORE, CLASS_BRANCH: begin
        result.rs1_en = 1'b1;
        result.rs2_en = 1'b1;
      end
      CLASS_JAL: result.rd_en = result.rd != '0;
      CLASS_FPU: begin
        result.fpu_op = fpu_op_e'($urandom_range(int'(FPU_ADD), int'(FPU_CVT_S_WU)));
        result.rs1_en = 1'b1;
        result.rs2_en = !(result.fpu_op inside {FPU_CLASS, FPU_CVT_W_S, FPU_CVT_WU_S,
                                                FPU_CVT_S_W, FPU_CVT_S_WU});
        if (result.fpu_op inside {FPU_MADD, FPU_MSUB, FPU_NMSUB, FPU_NMADD}) begin
          result.rs3 = REG_AW'($urandom_range(0, NUM_HAZARD_REGS - 1));
          result.rs3_en = 1'b1;
        end
        result.rd_en = result.rd != '0;
      end
      CLASS_FPU_ITER: begin
        result.fpu_op = ($urandom_range(0, 1) != 0) ? FPU_DIV : FPU_SQRT;
        result.rs1_en = 1'b1;
        result.rs2_en = result.fpu_op == FPU_DIV;
        result.rd_en  = result.rd != '0;
      end
      default:   ;
    endcase
    if (!result.rs2_en) result.rs2 = '0;

    // Ops without an rm field keep it zero
    if (cls inside {CLASS_FPU, CLASS_FPU_ITER} &&
        !(result.fpu_op inside {FPU_SGNJ, FPU_SGNJN, FPU_SGNJX, FPU_MIN, FPU_MAX, FPU_EQ, FPU_LT,
                                FPU_LE, FPU_CLASS})) begin
      result.fpu_rm = ($urandom_range(0, 2) == 0) ? RM_DYN : fpu_rm_e'($urandom_range(0, 4));
    end

    // CSR accesses lean on the float CSRs
    if (cls == CLASS_CSR) begin
      result.csr_addr  = ($urandom_range(0, 3) != 0) ? 12'($urandom_range(1, 3)) : CSR_MSTATUS;
      result.csr_write = $urandom_range(0, 1) != 0;
    end
    return result;
  endfunction

  function automatic bit is_float(decoded_t dec);
    return dec.cls inside {CLASS_FPU, CLASS_FPU_ITER};
  endfunction

  function automatic bit is_dynamic(decoded_t dec);
    return is_float(dec) && dec.fpu_rm == RM_DYN;
  endfunction

  function automatic bit writes_frm(decoded_t dec);
    return dec.cls == CLASS_CSR && dec.csr_write && dec.csr_addr inside {CSR_FRM, CSR_FCSR};
  endfunction

  function automatic bit is_memory(decoded_t dec);
    return (dec.cls == CLASS_LOAD) || (dec.cls == CLASS_STORE);
  endfunction

  function automatic bit is_jump(decoded_t dec);
    return (dec.cls == CLASS_BRANCH) || (dec.cls == CLASS_JAL) || (dec.cls == CLASS_JALR);
  endfunction

  function automatic bit alone(decoded_t dec);
    return dec.cls inside {CLASS_CSR, CLASS_FENCE, CLASS_FENCE_I, CLASS_SYSTEM, CLASS_ILLEGAL};
  endfunction

  function automatic bit taken_transfer(decoded_t dec, fetch_instr_t slot);
    return (dec.cls == CLASS_JAL) || ((dec.cls == CLASS_BRANCH) && slot.pred_taken);
  endfunction

  function automatic int latency(decoded_t dec);
    if (dec.cls == CLASS_LOAD) return 1;
    if ((dec.cls == CLASS_MUL) || (dec.cls == CLASS_CSR) || (dec.cls == CLASS_FPU)) return 2;
    return 0;
  endfunction

  function automatic bit operands_ready(decoded_t dec);
    if (dec.rs1_en && (ready_at[dec.rs1] > cycle)) return 1'b0;
    if (dec.rs2_en && (ready_at[dec.rs2] > cycle)) return 1'b0;
    if (dec.rs3_en && (ready_at[dec.rs3] > cycle)) return 1'b0;
    return 1'b1;
  endfunction

  // At least K unfrozen cycles strictly between the anchor and this cycle
  function automatic bit stream_released();
    int unfrozen;
    unfrozen = 0;
    for (int index = anchor + 1; index < cycle; index++) begin
      if (!frozen_cycle.exists(index)) unfrozen++;
    end
    return unfrozen >= anchor_k;
  endfunction

  task automatic drive_inputs();
    for (int slot = 0; slot < 2; slot++) begin
      decoded[slot] = random_decode();
      fetch_instr[slot] = '0;
      fetch_instr[slot].pc = 32'h8000_0000 + 32'($urandom_range(0, 1023)) * 4;
      fetch_instr[slot].pred_taken = (decoded[slot].cls == CLASS_JAL) ||
          ((decoded[slot].cls == CLASS_BRANCH) && ($urandom_range(0, 1) != 0));
      fetch_instr[slot].btic_hit = fetch_instr[slot].pred_taken && ($urandom_range(0, 1) != 0);
    end
    fetch_instr[0].valid = $urandom_range(0, 9) != 0;
    fetch_instr[1].valid = fetch_instr[0].valid && ($urandom_range(0, 4) != 0) &&
        !taken_transfer(decoded[0], fetch_instr[0]);
    hold = $urandom_range(0, 15) == 0;
    redirect_valid = $urandom_range(0, 29) == 0;
    div_busy = $urandom_range(0, 24) == 0;
    ex_itcm_load = $urandom_range(0, 19) == 0;
    ex_itcm_store = !ex_itcm_load && ($urandom_range(0, 24) == 0);
    ex_redirect = $urandom_range(0, 24) == 0;
    wb_redirect = $urandom_range(0, 39) == 0;

    // The back end flags a write of frm or fcsr in EX, MEM or WB. We raise it
    // for the three cycles after such a write issues, and now and then on its
    // own, because the window itself is formed outside the issue unit.
    frm_write_busy = (cycle < frm_write_until) || ($urandom_range(0, 29) == 0);
    for (int slot = 0; slot < 2; slot++) dynamic_rm[slot] = is_dynamic(decoded[slot]);

    // The frame of a stacked take holds loads and stores back for a few
    // cycles, and the sequencer outside the issue unit forms that window
    mem_hold = $urandom_range(0, 19) == 0;
  endtask

  // Expected issue of this cycle, then the model's state for the next one
  task automatic check_and_advance();
    bit expect_a;
    bit expect_b;
    bit allowed;
    bit released_now;
    bit store_last;
    bit ends_group;
    bit same_unit;
    bit dependent;
    bit pipe1;
    bit rm_hold_a;
    bit rm_hold_b;

    if (hold) begin
      count_holds++;
      if (issue != 2'b00) begin
        errors++;
        $error("cycle %0d: issue %b in a slot cycle", cycle, issue);
      end
      return;
    end

    released_now = stream_released();
    store_last = last_store == cycle - 1;
    rm_hold_a = frm_write_busy && is_dynamic(decoded[0]);
    rm_hold_b = frm_write_busy && is_dynamic(decoded[1]);
    allowed = !redirect_valid && released_now && !frozen_cycle.exists(cycle) && !div_busy;
    expect_a = allowed && fetch_instr[0].valid && operands_ready(decoded[0]) &&
        !(is_memory(decoded[0]) && (store_last || mem_hold)) && !rm_hold_a;
    ends_group = taken_transfer(decoded[0], fetch_instr[0]) ||
        (decoded[0].cls inside {CLASS_JALR, CLASS_DIV, CLASS_FPU_ITER});
    same_unit = (is_memory(decoded[0]) && is_memory(decoded[1])) ||
        ((decoded[0].cls inside {CLASS_MUL, CLASS_DIV}) &&
         (decoded[1].cls inside {CLASS_MUL, CLASS_DIV})) ||
        (is_jump(decoded[0]) && is_jump(decoded[1])) ||
        (is_float(decoded[0]) && is_float(decoded[1]));
    dependent    = decoded[0].rd_en &&
        ((decoded[1].rs1_en && (decoded[1].rs1 == decoded[0].rd)) ||
         (decoded[1].rs2_en && (decoded[1].rs2 == decoded[0].rd)) ||
         (decoded[1].rs3_en && (decoded[1].rs3 == decoded[0].rd)) ||
         (decoded[1].rd_en && (decoded[1].rd == decoded[0].rd)));
    expect_b = expect_a && fetch_instr[1].valid && !alone(decoded[0]) && !alone(decoded[1]) &&
        !ends_group && !same_unit && !dependent && operands_ready(decoded[1]) &&
        !(is_memory(decoded[1]) && (store_last || mem_hold)) && !rm_hold_b;

    if (issue != {expect_b, expect_a}) begin
      errors++;
      $error("cycle %0d: issue %b, model %b (released %0d frozen %0d)", cycle, issue, {
             expect_b, expect_a}, released_now, frozen_cycle.exists(cycle));
    end
    pipe1 = is_memory(decoded[0]) || (expect_b && is_jump(decoded[1]));
    if (expect_a && (slot_a_pipe1 != pipe1)) begin
      errors++;
      $error("cycle %0d: slot A to pipe %0d, model pipe %0d", cycle, slot_a_pipe1, pipe1);
    end

    // Outcome counts
    if (expect_b) count_pairs++;
    else if (expect_a) count_singles++;
    if (expect_b && (is_float(decoded[0]) || is_float(decoded[1]))) count_float_pairs++;
    if (expect_a && fetch_instr[1].valid && is_float(decoded[0]) && is_float(decoded[1]))
      count_float_splits++;
    if (allowed && fetch_instr[0].valid && rm_hold_a) count_rm_holds++;
    if (allowed && fetch_instr[0].valid && decoded[0].rs3_en && ready_at[decoded[0].rs3] > cycle)
      count_rs3_stalls++;
    if (fetch_instr[0].valid && !redirect_valid && !div_busy) begin
      if (!released_now) count_release_waits++;
      else if (frozen_cycle.exists(cycle)) count_frozen++;
      else if (!operands_ready(decoded[0])) count_operand_stalls++;
      else if (is_memory(decoded[0]) && store_last) count_store_stalls++;
      else if (is_memory(decoded[0]) && mem_hold) count_mem_holds++;
    end

    // Results
    if (expect_a && decoded[0].rd_en) ready_at[decoded[0].rd] = cycle + 1 + latency(decoded[0]);
    if (expect_b && decoded[1].rd_en) ready_at[decoded[1].rd] = cycle + 1 + latency(decoded[1]);
    if ((expect_a && decoded[0].cls == CLASS_STORE) || (expect_b && decoded[1].cls == CLASS_STORE))
      last_store = cycle;
    if (expect_a && writes_frm(decoded[0])) frm_write_until = cycle + 4;

    // Frozen cycles
    if (wb_redirect) begin
      foreach (frozen_cycle[index]) if (index > cycle) frozen_cycle.delete(index);
    end else begin
      if (ex_itcm_load || ex_itcm_store) frozen_cycle[cycle+1] = 1'b1;
      if (ex_itcm_store) frozen_cycle[cycle+2] = 1'b1;
    end

    // Anchors
    if (wb_redirect) begin
      anchor   = cycle;
      anchor_k = 3;
    end else if (ex_redirect) begin
      anchor   = cycle - 1;
      anchor_k = 4;
    end else if (expect_b && taken_transfer(decoded[1], fetch_instr[1])) begin
      anchor   = cycle;
      anchor_k = fetch_instr[1].btic_hit ? 0 : 2;
    end else if (expect_a && taken_transfer(decoded[0], fetch_instr[0])) begin
      anchor   = cycle;
      anchor_k = fetch_instr[0].btic_hit ? 0 : 2;
    end

    cycle++;
  endtask

  initial begin
    errors               = 0;
    count_pairs          = 0;
    count_singles        = 0;
    count_release_waits  = 0;
    count_frozen         = 0;
    count_operand_stalls = 0;
    count_store_stalls   = 0;
    count_holds          = 0;
    count_float_pairs    = 0;
    count_float_splits   = 0;
    count_rm_holds       = 0;
    count_rs3_stalls     = 0;
    count_mem_holds      = 0;
    frm_write_until      = 0;
    cycle                = 0;
    last_store           = -10;
    anchor               = -1;
    anchor_k             = 3;
    foreach (ready_at[index]) ready_at[index] = 0;
    run = 1'b0;
    drive_inputs();
    hold = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    run = 1'b1;
    for (int step = 0; step < NUM_CYCLES; step++) begin
      drive_inputs();
      #4;
      check_and_advance();
      @(negedge clk);
    end
    $display(
        "pairs %0d singles %0d release waits %0d frozen %0d operand stalls %0d store stalls %0d holds %0d",
        count_pairs, count_singles, count_release_waits, count_frozen, count_operand_stalls,
        count_store_stalls, count_holds);
    $display("float pairs %0d float splits %0d rm holds %0d rs3 stalls %0d frame holds %0d",
             count_float_pairs, count_float_splits, count_rm_holds, count_rs3_stalls,
             count_mem_holds);
    if ((count_pairs == 0) || (count_singles == 0) || (count_release_waits == 0) ||
        (count_frozen == 0) || (count_operand_stalls == 0) || (count_store_stalls == 0) ||
        (count_holds == 0) || (count_float_pairs == 0) || (count_float_splits == 0) ||
        (count_rm_holds == 0) || (count_rs3_stalls == 0) || (count_mem_holds == 0)) begin
      $error("a stall or issue kind was never seen");
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS");
    $finish;
  end

endmodule
