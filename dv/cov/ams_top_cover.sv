// Cover points of the whole core complex
module ams_top_cover
  import ams_pkg::*;
#(
    parameter int unsigned NUM_IRQ = NUM_IRQ_DEFAULT
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic          [NUM_IRQ-1:0]  irq_i,
    input logic                         dbg_halted,
    input commit_trace_t                commit_trace,
    input logic                         hart_block,
    input logic                         hart_rst_n,
    input logic                         core_slot_hold,
    input tcm_ecc_report_t              core_itcm_fetch_even_ecc,
    input tcm_ecc_report_t              core_itcm_fetch_odd_ecc,
    input tcm_ecc_report_t              core_itcm_data_ecc,
    input tcm_ecc_report_t              core_dtcm_data_ecc,
    input logic                         core_dbg_halted,
    input logic                         core_dbg_reg_done,
    input logic                         dbg_reg_req_i
);
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  both_lanes_commit : cover property (commit_trace.lane0.valid && !commit_trace.lane0.trap
      && commit_trace.lane1.valid && !commit_trace.lane1.trap);
  lane1_exception_beside_lane0_commit : cover property (commit_trace.lane0.valid
      && !commit_trace.lane0.trap && commit_trace.lane1.valid && commit_trace.lane1.trap);
  interrupt_raised_while_halted : cover property (dbg_halted && (|(irq_i & ~$past(irq_i))));

  // Block cycles before a core reset, with the hart still out of reset
  logic block_cycle;
  assign block_cycle = hart_block && hart_rst_n;

  block_with_slot_held : cover property (block_cycle && core_slot_hold);
  block_with_ecc_report : cover property (block_cycle && (core_itcm_fetch_even_ecc.valid
      || core_itcm_fetch_odd_ecc.valid || core_itcm_data_ecc.valid || core_dtcm_data_ecc.valid));
  block_with_hart_halted : cover property (block_cycle && core_dbg_halted);
  block_with_debug_access_open : cover property (block_cycle && dbg_reg_req_i && !core_dbg_reg_done);
endmodule

bind ams_top ams_top_cover #(.NUM_IRQ(NUM_IRQ)) u_top_cover (.*);

// Float instructions at the hart's level, from the commit trace, the float
// CSRs and the back end's ports
module ams_float_cover
  import ams_pkg::*;
  import ams_fpu_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        freeze_i,
    input logic                        periph_stall_o,
    input fetch_instr_t    [      1:0] fetch_instr_i,
    input logic            [      1:0] fetch_issue_cnt_o,
    input fetch_redirect_t             fetch_redirect_o,
    input commit_trace_t               commit_trace_o,
    input logic                        irq_take_o,
    input logic                        fpu_valid_ex_o,
    input logic                        fpu_iter_start_o,
    input logic                        fpu_iter_sqrt_o,
    input logic                        fpu_iter_busy_i,
    input logic            [FRM_W-1:0] csr_frm,
    input fpu_flags_t                  csr_fflags
);
  localparam logic [6:0] OPCODE_OP_FP = 7'b1010011;
  localparam logic [6:0] OPCODE_MADD = 7'b1000011;
  localparam logic [6:0] OPCODE_MSUB = 7'b1000111;
  localparam logic [6:0] OPCODE_NMSUB = 7'b1001011;
  localparam logic [6:0] OPCODE_NMADD = 7'b1001111;
  localparam logic [6:0] OPCODE_SYSTEM = 7'b1110011;
  localparam int unsigned AGE_W = 3;
  localparam logic [AGE_W-1:0] AGE_OLD = 3'd4;
  localparam logic [AGE_W-1:0] GAP_MAX = 3'd7;

  // Float instructions of the specification's table
  typedef enum logic [4:0] {
    FLOAT_NONE,
    FLOAT_FADD,
    FLOAT_FSUB,
    FLOAT_FMUL,
    FLOAT_FDIV,
    FLOAT_FSQRT,
    FLOAT_FSGNJ,
    FLOAT_FSGNJN,
    FLOAT_FSGNJX,
    FLOAT_FMIN,
    FLOAT_FMAX,
    FLOAT_FLE,
    FLOAT_FLT,
    FLOAT_FEQ,
    FLOAT_FCLASS,
    FLOAT_FCVT_W_S,
    FLOAT_FCVT_WU_S,
    FLOAT_FCVT_S_W,
    FLOAT_FCVT_S_WU,
    FLOAT_FMADD,
    FLOAT_FMSUB,
    FLOAT_FNMSUB,
    FLOAT_FNMADD
  } float_instr_e;

  function automatic float_instr_e float_kind(logic [31:0] instr);
    logic [6:0] funct7;
    logic [2:0] funct3;
    logic [4:0] rs2;
    funct7 = instr[31:25];
    funct3 = instr[14:12];
    rs2    = instr[24:20];
    if (instr[26:25] != 2'b00) return FLOAT_NONE;
    unique case (instr[6:0])
      OPCODE_MADD:  return FLOAT_FMADD;
      OPCODE_MSUB:  return FLOAT_FMSUB;
      OPCODE_NMSUB: return FLOAT_FNMSUB;
      OPCODE_NMADD: return FLOAT_FNMADD;
      OPCODE_OP_FP: ;
      default:      return FLOAT_NONE;
    endcase
    unique case (funct7)
      7'b0000000: return FLOAT_FADD;
      7'b0000100: return FLOAT_FSUB;
      7'b0001000: return FLOAT_FMUL;
      7'b0001100: return FLOAT_FDIV;
      7'b0101100: return FLOAT_FSQRT;
      7'b0010000:
      return funct3 == 3'b000 ? FLOAT_FSGNJ : funct3 == 3'b001 ? FLOAT_FSGNJN :
          funct3 == 3'b010 ? FLOAT_FSGNJX : FLOAT_NONE;
      7'b0010100: return funct3 == 3'b000 ? FLOAT_FMIN : funct3 == 3'b001 ? FLOAT_FMAX : FLOAT_NONE;
      7'b1010000:
      return funct3 == 3'b000 ? FLOAT_FLE : funct3 == 3'b001 ? FLOAT_FLT :
          funct3 == 3'b010 ? FLOAT_FEQ : FLOAT_NONE;
      7'b1110000: return funct3 == 3'b001 ? FLOAT_FCLASS : FLOAT_NONE;
      7'b1100000: return rs2 == 5'd0 ? FLOAT_FCVT_W_S : FLOAT_FCVT_WU_S;
      7'b1101000: return rs2 == 5'd0 ? FLOAT_FCVT_S_W : FLOAT_FCVT_S_WU;
      default: return FLOAT_NONE;
    endcase
  endfunction

  function automatic logic has_rm(float_instr_e kind);
    return kind inside {FLOAT_FADD, FLOAT_FSUB, FLOAT_FMUL, FLOAT_FDIV, FLOAT_FSQRT,
        FLOAT_FCVT_W_S, FLOAT_FCVT_WU_S, FLOAT_FCVT_S_W, FLOAT_FCVT_S_WU, FLOAT_FMADD,
        FLOAT_FMSUB, FLOAT_FNMSUB, FLOAT_FNMADD};
  endfunction

  function automatic logic is_iterative_kind(float_instr_e kind);
    return kind inside {FLOAT_FDIV, FLOAT_FSQRT};
  endfunction

  function automatic logic is_fma_kind(float_instr_e kind);
    return kind inside {FLOAT_FMADD, FLOAT_FMSUB, FLOAT_FNMSUB, FLOAT_FNMADD};
  endfunction

  // Class of an instruction for the pairing points, compressed forms in [15:0]
  function automatic instr_class_e class_of(logic [31:0] instr);
    float_instr_e kind;
    kind = float_kind(instr);
    if (kind != FLOAT_NONE) return is_iterative_kind(kind) ? CLASS_FPU_ITER : CLASS_FPU;
    if (instr[1:0] == 2'b00) begin
      if (instr[15:13] == 3'b010) return CLASS_LOAD;
      if (instr[15:13] == 3'b110) return CLASS_STORE;
      return CLASS_ALU;
    end
    if (instr[1:0] == 2'b01) begin
      if (instr[15:13] inside {3'b001, 3'b101}) return CLASS_JAL;
      if (instr[15:13] inside {3'b110, 3'b111}) return CLASS_BRANCH;
      return CLASS_ALU;
    end
    if (instr[1:0] == 2'b10) begin
      if (instr[15:13] == 3'b010) return CLASS_LOAD;
      if (instr[15:13] == 3'b110) return CLASS_STORE;
      if (instr[15:13] == 3'b100 && instr[6:2] == '0) begin
        return instr[11:7] != '0 ? CLASS_JALR : CLASS_SYSTEM;
      end
      return CLASS_ALU;
    end
    unique case (instr[6:0])
      7'b0000011: return CLASS_LOAD;
      7'b0100011: return CLASS_STORE;
      7'b1100011: return CLASS_BRANCH;
      7'b1101111: return CLASS_JAL;
      7'b1100111: return CLASS_JALR;
      7'b0110011: begin
        if (instr[31:25] != 7'b0000001) return CLASS_ALU;
        return instr[14] ? CLASS_DIV : CLASS_MUL;
      end
      7'b0010011, 7'b0110111, 7'b0010111: return CLASS_ALU;
      OPCODE_SYSTEM: return instr[13:12] != 2'b00 ? CLASS_CSR : CLASS_SYSTEM;
      default: return CLASS_FENCE;
    endcase
  endfunction

  // CSR instructions on the float CSRs: which CSR, and whether they write it
  function automatic logic csr_on(logic [31:0] instr, logic [11:0] number);
    return instr[6:0] == OPCODE_SYSTEM && instr[13:12] != 2'b00 && instr[31:20] == number;
  endfunction

  function automatic logic csr_writes(logic [31:0] instr);
    return instr[13:12] == 2'b01 || instr[19:15] != '0;
  endfunction

  // Committed lanes
  commit_lane_t [1:0] lane;
  logic         [1:0] retired;
  float_instr_e [1:0] kind;
  logic         [1:0] float_retired;
  logic               moving;
  logic               slot;

  assign lane   = {commit_trace_o.lane1, commit_trace_o.lane0};
  assign moving = !freeze_i;
  assign slot   = freeze_i && !periph_stall_o;

  for (genvar index = 0; index < 2; index++) begin : gen_lane
    assign retired[index] = lane[index].valid && !lane[index].trap;
    assign kind[index] = retired[index] ? float_kind(lane[index].instr) : FLOAT_NONE;
    assign float_retired[index] = kind[index] != FLOAT_NONE;
  end

  // Youngest commit of the cycle and the moving cycles since the one before
  logic                     any_retired;
  commit_lane_t             youngest;
  float_instr_e             youngest_kind;
  logic         [     31:0] last_pc_q;
  logic         [     31:0] last_instr_q;
  float_instr_e             last_kind_q;
  logic         [AGE_W-1:0] gap_q;

  assign any_retired   = retired != '0;
  assign youngest      = retired[1] ? lane[1] : lane[0];
  assign youngest_kind = retired[1] ? kind[1] : kind[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pc_q    <= '0;
      last_instr_q <= '0;
      last_kind_q  <= FLOAT_NONE;
      gap_q        <= GAP_MAX;
    end else if (moving) begin
      if (any_retired) begin
        last_pc_q    <= youngest.pc;
        last_instr_q <= youngest.instr;
        last_kind_q  <= youngest_kind;
        gap_q        <= AGE_W'(1);
      end else if (gap_q != GAP_MAX) begin
        gap_q <= gap_q + AGE_W'(1);
      end
    end
  end

  // The oldest commit of this cycle is the next instruction behind the last one
  logic         next_in_order;
  float_instr_e next_kind;

  assign next_in_order = moving && retired[0] && lane[0].pc == last_pc_q + 32'd4;
  assign next_kind     = kind[0];

  // Instructions and rounding modes
  float_instr_e       sampled_kind;
  logic         [2:0] sampled_rm;
  logic         [2:0] sampled_frm;
  logic               sampled_has_rm;

  covergroup cg_float_commit;
    instruction: coverpoint sampled_kind {bins kind[] = {[FLOAT_FADD : FLOAT_FNMADD]};}
    static_rm: coverpoint sampled_rm iff (sampled_has_rm && sampled_rm != RM_DYN) {
      bins rm[] = {[RM_RNE : RM_RMM]};
    }
    dynamic_rm: coverpoint sampled_frm iff (sampled_has_rm && sampled_rm == RM_DYN) {
      bins rm[] = {[RM_RNE : RM_RMM]};
    }
  endgroup

  // Moving cycles since the last commit that wrote each register, 1 when it
  // committed in the cycle before
  logic [NUM_REGS-1:0][AGE_W-1:0] age_q;
  logic [   AGE_W-1:0]            sampled_age;

  covergroup cg_float_rs3;
    rs3_producer: coverpoint sampled_age {
      bins from_mem = {1};
      bins from_wb = {2};
      bins from_last_write = {3};
      bins from_register_file = {AGE_OLD};
    }
  endgroup

  cg_float_commit float_commits = new();
  cg_float_rs3    float_rs3 = new();

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int index = 0; index < 2; index++) begin
        if (float_retired[index]) begin
          sampled_kind   = kind[index];
          sampled_rm     = lane[index].instr[14:12];
          sampled_frm    = csr_frm;
          sampled_has_rm = has_rm(kind[index]);
          float_commits.sample();
          if (is_fma_kind(kind[index]) && lane[index].instr[31:27] != '0) begin
            sampled_age = age_q[lane[index].instr[31:27]];
            float_rs3.sample();
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= {NUM_REGS{AGE_OLD}};
    end else if (moving) begin
      for (int unsigned register = 0; register < NUM_REGS; register++) begin
        if ((retired[0] && lane[0].rd_we && lane[0].rd == REG_AW'(register)) ||
            (retired[1] && lane[1].rd_we && lane[1].rd == REG_AW'(register))) begin
          age_q[register] <= AGE_W'(1);
        end else if (age_q[register] != AGE_OLD) begin
          age_q[register] <= age_q[register] + AGE_W'(1);
        end
      end
    end
  end

  // Stage of the pipelined float ops: issued in the last moving cycle and not
  // flushed by a redirect there, or in EX in the last moving cycle
  logic         [1:0] issued;
  instr_class_e [1:0] issued_class;
  logic               float_issued;
  logic               ex_float_q;
  logic               mem_float_q;
  logic               float_in_ex;
  logic               iter_sqrt_q;

  for (genvar index = 0; index < 2; index++) begin : gen_issue
    assign issued[index] = moving && fetch_issue_cnt_o > 2'(index) && !fetch_instr_i[index].fault;
    assign issued_class[index] = class_of(fetch_instr_i[index].instr);
  end

  assign float_issued = (issued[0] && issued_class[0] == CLASS_FPU) ||
      (issued[1] && issued_class[1] == CLASS_FPU);
  assign float_in_ex = ex_float_q && !fetch_redirect_o.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_float_q  <= 1'b0;
      mem_float_q <= 1'b0;
      iter_sqrt_q <= 1'b0;
    end else begin
      if (moving) begin
        ex_float_q  <= float_issued;
        mem_float_q <= fpu_valid_ex_o;
      end
      if (fpu_iter_start_o) begin
        iter_sqrt_q <= fpu_iter_sqrt_o;
      end
    end
  end

  // A slot cycle since the last moving cycle
  logic slot_since_move_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_since_move_q <= 1'b0;
    end else begin
      slot_since_move_q <= !moving && (slot || slot_since_move_q);
    end
  end

  // The float CSRs in the cycle before
  logic       float_retired_q;
  fpu_flags_t fflags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      float_retired_q <= 1'b0;
      fflags_q        <= '0;
    end else begin
      float_retired_q <= float_retired != '0;
      fflags_q        <= csr_fflags;
    end
  end

  // CSR instructions and float ops one behind the other
  logic last_float;
  logic last_frm_write;
  logic last_frm_read;
  logic last_fflags_write;
  logic next_float;
  logic next_rounded;
  logic next_dynamic;
  logic next_fflags_read;
  logic next_fcsr_read;

  assign last_float = last_kind_q != FLOAT_NONE;
  assign last_frm_write = (csr_on(last_instr_q, CSR_FRM) || csr_on(last_instr_q, CSR_FCSR)) &&
      csr_writes(last_instr_q);
  assign last_frm_read = (csr_on(last_instr_q, CSR_FRM) || csr_on(last_instr_q, CSR_FCSR)) &&
      !csr_writes(last_instr_q);
  assign last_fflags_write =
      (csr_on(last_instr_q, CSR_FFLAGS) || csr_on(last_instr_q, CSR_FCSR)) &&
      csr_writes(last_instr_q);
  assign next_float = next_in_order && next_kind != FLOAT_NONE;
  assign next_rounded = next_in_order && has_rm(next_kind);
  assign next_dynamic = next_rounded && lane[0].instr[14:12] == RM_DYN;
  assign next_fflags_read = next_in_order && csr_on(lane[0].instr, CSR_FFLAGS) &&
      lane[0].instr[11:7] != '0;
  assign next_fcsr_read = next_in_order && csr_on(lane[0].instr, CSR_FCSR) &&
      lane[0].instr[11:7] != '0;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Flags accrued by a committed float op
  flag_nv_accrued : cover property (float_retired_q && !fflags_q.nv && csr_fflags.nv);
  flag_dz_accrued : cover property (float_retired_q && !fflags_q.dz && csr_fflags.dz);
  flag_of_accrued : cover property (float_retired_q && !fflags_q.of && csr_fflags.of);
  flag_uf_accrued : cover property (float_retired_q && !fflags_q.uf && csr_fflags.uf);
  flag_nx_accrued : cover property (float_retired_q && !fflags_q.nx && csr_fflags.nx);

  // Interrupt taken with a float op in each stage, and during the iterative ops
  irq_float_in_ex : cover property (irq_take_o && float_in_ex);
  irq_float_in_mem : cover property (irq_take_o && mem_float_q);
  irq_float_in_wb : cover property (irq_take_o && float_retired != '0);
  irq_during_fdiv : cover property (irq_take_o && fpu_iter_busy_i && !iter_sqrt_q);
  irq_during_fsqrt : cover property (irq_take_o && fpu_iter_busy_i && iter_sqrt_q);

  // Slot cycles inside a float op
  slot_float_in_ex : cover property (slot && fpu_valid_ex_o);
  slot_float_in_mem : cover property (slot && mem_float_q);
  slot_float_in_wb : cover property (moving && slot_since_move_q && float_retired != '0);
  slot_during_iterative : cover property (slot && fpu_iter_busy_i);

  // A write of frm holds a dynamic-rm op for three cycles, so the one right
  // behind it commits four cycles after it
  dynamic_rm_waits_for_frm_write : cover property (next_dynamic && last_frm_write &&
      gap_q == AGE_W'(4));
  static_rm_behind_frm_write : cover property (next_rounded && !next_dynamic && last_frm_write &&
      gap_q == AGE_W'(1));
  dynamic_rm_behind_frm_read : cover property (next_dynamic && last_frm_read &&
      gap_q == AGE_W'(1));

  // Flags read and written right beside a float op
  fflags_read_behind_float : cover property (next_fflags_read && last_float && gap_q == AGE_W'(1));
  fcsr_read_behind_float : cover property (next_fcsr_read && last_float && gap_q == AGE_W'(1));
  float_behind_fflags_write : cover property (next_float && last_fflags_write &&
      gap_q == AGE_W'(1));

  // A float op issued beside each other class, slot A first
  logic pair;

  assign pair = issued[1];

  pair_float_alu : cover property (pair && issued_class == {CLASS_ALU, CLASS_FPU});
  pair_float_branch : cover property (pair && issued_class == {CLASS_BRANCH, CLASS_FPU});
  pair_float_jal : cover property (pair && issued_class == {CLASS_JAL, CLASS_FPU});
  pair_float_jalr : cover property (pair && issued_class == {CLASS_JALR, CLASS_FPU});
  pair_float_load : cover property (pair && issued_class == {CLASS_LOAD, CLASS_FPU});
  pair_float_store : cover property (pair && issued_class == {CLASS_STORE, CLASS_FPU});
  pair_float_mul : cover property (pair && issued_class == {CLASS_MUL, CLASS_FPU});
  pair_float_div : cover property (pair && issued_class == {CLASS_DIV, CLASS_FPU});
  pair_alu_float : cover property (pair && issued_class == {CLASS_FPU, CLASS_ALU});
  pair_branch_float : cover property (pair && issued_class == {CLASS_FPU, CLASS_BRANCH});
  pair_load_float : cover property (pair && issued_class == {CLASS_FPU, CLASS_LOAD});
  pair_store_float : cover property (pair && issued_class == {CLASS_FPU, CLASS_STORE});
  pair_mul_float : cover property (pair && issued_class == {CLASS_FPU, CLASS_MUL});
  pair_alu_iterative : cover property (pair && issued_class == {CLASS_FPU_ITER, CLASS_ALU});
  pair_mul_iterative : cover property (pair && issued_class == {CLASS_FPU_ITER, CLASS_MUL});
endmodule

bind ams_backend ams_float_cover u_float_cover (.*);
