// Issue control of ID. Slot A issues when the stream is released, its
// operands are ready, the cycle is not frozen, no divide runs and the store
// rule allows it, and slot B joins it when the pairing rules allow. The
// release rule counts the unfrozen cycles after each redirect's anchor and
// holds the first instruction of the new stream until K of them have passed.
// A slave write into ITCM is anchored at its slot cycle but redirects in the
// first cycle after it, which already counts. An interrupt entry or tail
// chain is a WB redirect whose handler issues seven cycles after it. Debug
// holds issue while the hart is halted and lets one instruction through for a
// single step. A float op with the dynamic rounding mode waits while a CSR
// write of frm or fcsr is in EX, MEM or WB. While a stacked take writes its
// frame no load or store issues, so none reaches the DTCM port before the
// frame is done.
module ams_issue
  import ams_pkg::*;
  import ams_backend_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               hold_i,
    input  logic               run_i,
    input  fetch_instr_t [1:0] fetch_instr_i,
    input  decoded_t     [1:0] decoded_i,
    input  logic               redirect_valid_i,
    input  logic               div_busy_i,
    input  logic               ex_itcm_load_i,
    input  logic               ex_itcm_store_i,
    input  logic               ex_redirect_i,
    input  logic               wb_redirect_i,
    // Anchored at the last frozen cycle before this one
    input  logic               wb_anchor_early_i = 1'b0,
    // The WB redirect enters an interrupt handler through the vector table
    input  logic               irq_entry_i = 1'b0,
    // Halted, or a single step whose instruction has issued
    input  logic               debug_hold_i = 1'b0,
    // Single step: slot A alone
    input  logic               single_i = 1'b0,
    // Float op with rm 111 in each slot, and a write of frm in flight
    input  logic         [1:0] dynamic_rm_i = '0,
    input  logic               frm_write_busy_i = 1'b0,
    // Loads and stores wait
    input  logic               mem_hold_i = 1'b0,
    output logic         [1:0] issue_o,
    output logic               slot_a_pipe1_o,
    output logic               frozen_o,
    output logic               released_o
);

  localparam int unsigned WAIT_W = 3;
  localparam int unsigned LATENCY_W = 2;

  localparam logic [WAIT_W-1:0] K_START = WAIT_W'(3);
  localparam logic [WAIT_W-1:0] K_WB = WAIT_W'(3);
  localparam logic [WAIT_W-1:0] K_IRQ = WAIT_W'(6);
  localparam logic [WAIT_W-1:0] K_EX = WAIT_W'(4);
  localparam logic [WAIT_W-1:0] K_BTIC_MISS = WAIT_W'(2);
  localparam logic [WAIT_W-1:0] K_BTIC_HIT = WAIT_W'(0);

  logic [NUM_REGS-1:0][LATENCY_W-1:0] scoreboard_q;
  logic [NUM_REGS-1:0][LATENCY_W-1:0] scoreboard_d;
  logic [  WAIT_W-1:0]                release_wait_q;
  logic [  WAIT_W-1:0]                release_wait_d;
  logic [         1:0]                freeze_q;
  logic [         1:0]                freeze_d;
  logic                               store_issued_q;
  logic                               store_issued_d;
  logic                               state_en;

  logic                               issue_allowed;
  logic [         1:0]                ready;
  logic [         1:0]                mem_op;
  logic [         1:0]                transfer_taken;
  logic [         1:0]                rm_ready;
  logic                               slot_a_ends_group;
  logic                               pair_conflict;
  logic                               pair_dependent;
  logic                               issue_a;
  logic                               issue_b;

  function automatic logic [LATENCY_W-1:0] use_latency(instr_class_e cls);
    unique case (cls)
      CLASS_LOAD: return LATENCY_W'(1);
      CLASS_MUL, CLASS_CSR, CLASS_FPU: return LATENCY_W'(2);
      default: return LATENCY_W'(0);
    endcase
  endfunction

  assign state_en   = run_i && !hold_i;
  assign frozen_o   = freeze_q[0];
  assign released_o = (release_wait_q == '0);

  // Per slot conditions
  for (genvar slot = 0; slot < ISSUE_WIDTH; slot++) begin : gen_slot
    assign ready[slot] =
        !(decoded_i[slot].rs1_en && (scoreboard_q[decoded_i[slot].rs1] != '0)) &&
        !(decoded_i[slot].rs2_en && (scoreboard_q[decoded_i[slot].rs2] != '0)) &&
        !(decoded_i[slot].rs3_en && (scoreboard_q[decoded_i[slot].rs3] != '0));
    assign rm_ready[slot] = !(dynamic_rm_i[slot] && frm_write_busy_i);
    assign mem_op[slot] = is_mem(decoded_i[slot].cls);
    // A predicted transfer that the PMP refused still sent fetch to its
    // target, so the release rule waits as after any transfer. It traps in
    // WB before anything behind it commits.
    assign transfer_taken[slot] = (decoded_i[slot].cls == CLASS_JAL) ||
        ((decoded_i[slot].cls == CLASS_BRANCH) && fetch_instr_i[slot].pred_taken) ||
        (fetch_instr_i[slot].fault && fetch_instr_i[slot].pred_taken);
  end

  // Slot A
  assign issue_allowed = state_en && !redirect_valid_i && released_o && !frozen_o && !div_busy_i &&
      !debug_hold_i;

  assign issue_a = issue_allowed && fetch_instr_i[0].valid && ready[0] && rm_ready[0] &&
      !(mem_op[0] && (store_issued_q || mem_hold_i));

  // Slot B
  assign slot_a_ends_group = transfer_taken[0] || (decoded_i[0].cls == CLASS_JALR) || is_iterative(
      decoded_i[0].cls
  );

  assign pair_conflict = issues_alone(
      decoded_i[0].cls
  ) || issues_alone(
      decoded_i[1].cls
  ) || (mem_op[0] && mem_op[1]) || (is_muldiv(
      decoded_i[0].cls
  ) && is_muldiv(
      decoded_i[1].cls
  )) || (is_transfer(
      decoded_i[0].cls
  ) && is_transfer(
      decoded_i[1].cls
  )) || (is_float(
      decoded_i[0].cls
  ) && is_float(
      decoded_i[1].cls
  ));

  assign pair_dependent = decoded_i[0].rd_en && (
      (decoded_i[1].rs1_en && (decoded_i[1].rs1 == decoded_i[0].rd)) ||
      (decoded_i[1].rs2_en && (decoded_i[1].rs2 == decoded_i[0].rd)) ||
      (decoded_i[1].rs3_en && (decoded_i[1].rs3 == decoded_i[0].rd)) ||
      (decoded_i[1].rd_en && (decoded_i[1].rd == decoded_i[0].rd)));

  assign issue_b = issue_a && !single_i && fetch_instr_i[1].valid && !slot_a_ends_group && !pair_conflict &&
      !pair_dependent && ready[1] && rm_ready[1] && !(mem_op[1] && (store_issued_q || mem_hold_i));

  assign issue_o = {issue_b, issue_a};

  // Branches and jumps take pipe 0, memory ops pipe 1
  assign slot_a_pipe1_o = mem_op[0] || (issue_b && is_transfer(decoded_i[1].cls));

  // Scoreboard
  always_comb begin
    for (int unsigned index = 0; index < NUM_REGS; index++) begin
      scoreboard_d[index] =
          (scoreboard_q[index] != '0) ? scoreboard_q[index] - 1'b1 : scoreboard_q[index];
    end
    if (issue_a && decoded_i[0].rd_en) begin
      scoreboard_d[decoded_i[0].rd] = use_latency(decoded_i[0].cls);
    end
    if (issue_b && decoded_i[1].rd_en) begin
      scoreboard_d[decoded_i[1].rd] = use_latency(decoded_i[1].cls);
    end
  end

  // Store rule
  assign store_issued_d = (issue_a && (decoded_i[0].cls == CLASS_STORE)) ||
      (issue_b && (decoded_i[1].cls == CLASS_STORE));

  // Frozen cycles: an ITCM load in EX freezes the next cycle, a store the
  // next two. A WB redirect cancels every freeze still due.
  always_comb begin
    if (wb_redirect_i) begin
      freeze_d = '0;
    end else begin
      freeze_d[0] = freeze_q[1] || ex_itcm_load_i || ex_itcm_store_i;
      freeze_d[1] = ex_itcm_store_i;
    end
  end

  // Release rule. The EX redirect is registered one cycle after its anchor,
  // so that cycle counts at once when it is unfrozen.
  always_comb begin
    if (wb_redirect_i && irq_entry_i) begin
      release_wait_d = K_IRQ;
    end else if (wb_redirect_i) begin
      release_wait_d = wb_anchor_early_i ? K_WB - 1'b1 : K_WB;
    end else if (ex_redirect_i) begin
      release_wait_d = frozen_o ? K_EX : K_EX - 1'b1;
    end else if ((issue_a && transfer_taken[0]) || (issue_b && transfer_taken[1])) begin
      release_wait_d = (issue_b ? fetch_instr_i[1].btic_hit : fetch_instr_i[0].btic_hit) ?
          K_BTIC_HIT : K_BTIC_MISS;
    end else if (!frozen_o && !released_o) begin
      release_wait_d = release_wait_q - 1'b1;
    end else begin
      release_wait_d = release_wait_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scoreboard_q   <= '0;
      release_wait_q <= K_START;
      freeze_q       <= '0;
      store_issued_q <= 1'b0;
    end else if (state_en) begin
      scoreboard_q   <= scoreboard_d;
      release_wait_q <= release_wait_d;
      freeze_q       <= freeze_d;
      store_issued_q <= store_issued_d;
    end
  end

endmodule
