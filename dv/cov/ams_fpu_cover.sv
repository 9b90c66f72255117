// Cover points of the FPU

// Checked cases: operands, the model's result and flags, sampled by the
// unit testbench once a case has been compared
module ams_fpu_case_cover
  import ams_fpu_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              sample_i,
    input fpu_op_e           op_i,
    input fpu_rm_e           rm_i,
    input logic       [31:0] a_i,
    input logic       [31:0] b_i,
    input logic       [31:0] c_i,
    input logic       [31:0] result_i,
    input fpu_flags_t        flags_i
);
  localparam int unsigned FMA_FAR = 26;
  localparam int unsigned CANCELLED_BITS = 12;
  localparam logic [30:0] MIN_NORMAL = 31'h0080_0000;

  // Operand kinds
  localparam logic [2:0] KIND_ZERO = 3'd0;
  localparam logic [2:0] KIND_SUBNORMAL = 3'd1;
  localparam logic [2:0] KIND_NORMAL = 3'd2;
  localparam logic [2:0] KIND_INF = 3'd3;
  localparam logic [2:0] KIND_SIGNALING = 3'd4;
  localparam logic [2:0] KIND_QUIET = 3'd5;

  function automatic logic [2:0] kind_of(logic [31:0] value);
    fp_class_t cls;
    cls = classify(value);
    if (cls.zero) return KIND_ZERO;
    if (cls.subnormal) return KIND_SUBNORMAL;
    if (cls.normal) return KIND_NORMAL;
    if (cls.infinity) return KIND_INF;
    if (cls.signaling_nan) return KIND_SIGNALING;
    return KIND_QUIET;
  endfunction

  // Power of two of a finite nonzero value
  function automatic int scale_of(logic [31:0] value);
    int scale;
    if (value[30:23] != '0) return int'(value[30:23]) - 127;
    scale = -127;
    for (int bit_index = 22; bit_index >= 0; bit_index--) begin
      if (value[bit_index]) return scale;
      scale--;
    end
    return scale;
  endfunction

  logic       add_op;
  logic       mul_op;
  logic       fma_op;
  logic       div_op;
  logic       sqrt_op;
  logic       sign_op;
  logic       minmax_op;
  logic       compare_op;
  logic       to_int_op;
  logic       from_int_op;
  logic       reads_b;
  logic [2:0] a_kind;
  logic [2:0] b_kind;
  logic [2:0] c_kind;
  logic [2:0] result_kind;
  logic [3:0] a_signed_kind;
  logic [3:0] b_signed_kind;
  logic [3:0] c_signed_kind;
  logic       nv;
  logic       dz;
  logic       of;
  logic       uf;
  logic       nx;

  assign add_op      = op_i inside {FPU_ADD, FPU_SUB};
  assign mul_op      = op_i == FPU_MUL;
  assign fma_op      = op_i inside {FPU_MADD, FPU_MSUB, FPU_NMSUB, FPU_NMADD};
  assign div_op      = op_i == FPU_DIV;
  assign sqrt_op     = op_i == FPU_SQRT;
  assign sign_op     = op_i inside {FPU_SGNJ, FPU_SGNJN, FPU_SGNJX};
  assign minmax_op   = op_i inside {FPU_MIN, FPU_MAX};
  assign compare_op  = op_i inside {FPU_EQ, FPU_LT, FPU_LE};
  assign to_int_op   = op_i inside {FPU_CVT_W_S, FPU_CVT_WU_S};
  assign from_int_op = op_i inside {FPU_CVT_S_W, FPU_CVT_S_WU};
  assign reads_b     = add_op || mul_op || fma_op || div_op || sign_op || minmax_op || compare_op;
  assign a_kind      = kind_of(a_i);
  assign b_kind      = kind_of(b_i);
  assign c_kind      = kind_of(c_i);
  assign result_kind = kind_of(result_i);
  assign a_signed_kind = {a_i[31], a_kind};
  assign b_signed_kind = {b_i[31], b_kind};
  assign c_signed_kind = {c_i[31], c_kind};
  assign nv          = flags_i.nv;
  assign dz          = flags_i.dz;
  assign of          = flags_i.of;
  assign uf          = flags_i.uf;
  assign nx          = flags_i.nx;

  // FMA shape from the operands and the model's result
  logic finite_fma;
  logic effective_subtract;
  int   product_scale;
  int   addend_scale;
  int   result_scale;
  logic fma_cancellation;
  logic fma_addend_far_above;
  logic fma_addend_far_below;

  always_comb begin
    finite_fma = fma_op && a_kind inside {KIND_SUBNORMAL, KIND_NORMAL} &&
        b_kind inside {KIND_SUBNORMAL, KIND_NORMAL} &&
        c_kind inside {KIND_SUBNORMAL, KIND_NORMAL};
    effective_subtract = (a_i[31] ^ b_i[31] ^ (op_i inside {FPU_NMSUB, FPU_NMADD})) !=
        (c_i[31] ^ (op_i inside {FPU_MSUB, FPU_NMADD}));
    product_scale = scale_of(a_i) + scale_of(b_i);
    addend_scale = scale_of(c_i);
    result_scale = scale_of(result_i);
    fma_cancellation = finite_fma && effective_subtract &&
        product_scale <= addend_scale + 1 && addend_scale <= product_scale + 1 &&
        (result_kind == KIND_ZERO ||
         (result_kind inside {KIND_SUBNORMAL, KIND_NORMAL} &&
          result_scale + int'(CANCELLED_BITS) <= addend_scale));
    fma_addend_far_above = finite_fma && addend_scale >= product_scale + int'(FMA_FAR);
    fma_addend_far_below = finite_fma && addend_scale + int'(FMA_FAR) <= product_scale;
  end

  // Every op in every rounding mode
  covergroup cg_fpu_op_rm;
    op: coverpoint op_i {bins op[] = {[FPU_ADD : FPU_SQRT]};}
    rm: coverpoint rm_i {bins rm[] = {[RM_RNE : RM_RMM]};}
    op_rm: cross op, rm;
  endgroup

  // Operand kinds of both signs on each operand the op reads as a float,
  // the sign in bit 3
  covergroup cg_fpu_operand_kind;
    a: coverpoint a_signed_kind iff (!from_int_op) {bins kind[] = {[4'd0 : 4'd5], [4'd8 : 4'd13]};}
    b: coverpoint b_signed_kind iff (reads_b) {bins kind[] = {[4'd0 : 4'd5], [4'd8 : 4'd13]};}
    c: coverpoint c_signed_kind iff (fma_op) {bins kind[] = {[4'd0 : 4'd5], [4'd8 : 4'd13]};}
  endgroup

  // Pairs of kinds in the rounding two-operand ops
  logic [2:0] arithmetic_a_kind;
  logic [2:0] arithmetic_b_kind;

  covergroup cg_fpu_arithmetic_kinds;
    a: coverpoint arithmetic_a_kind {bins kind[] = {[0 : 5]};}
    b: coverpoint arithmetic_b_kind {bins kind[] = {[0 : 5]};}
    a_b: cross a, b;
  endgroup

  // Overflow results by rounding mode and sign
  covergroup cg_fpu_overflow;
    rm: coverpoint rm_i iff (of) {bins rm[] = {[RM_RNE : RM_RMM]};}
    sign: coverpoint result_i[31] iff (of);
    rm_sign: cross rm, sign;
  endgroup

  cg_fpu_op_rm            op_rm = new();
  cg_fpu_operand_kind     operand_kind = new();
  cg_fpu_arithmetic_kinds arithmetic_kinds = new();
  cg_fpu_overflow         overflow = new();

  always @(posedge clk_i) begin
    if (rst_ni && sample_i) begin
      op_rm.sample();
      operand_kind.sample();
      if (add_op || mul_op || div_op) begin
        arithmetic_a_kind = a_kind;
        arithmetic_b_kind = b_kind;
        arithmetic_kinds.sample();
      end
      overflow.sample();
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Flags by op class
  add_nv : cover property (sample_i && add_op && nv);
  add_of : cover property (sample_i && add_op && of);
  add_nx : cover property (sample_i && add_op && nx);
  add_exact : cover property (sample_i && add_op && result_kind == KIND_NORMAL && !nx);
  mul_nv : cover property (sample_i && mul_op && nv);
  mul_of : cover property (sample_i && mul_op && of);
  mul_uf : cover property (sample_i && mul_op && uf);
  mul_nx : cover property (sample_i && mul_op && nx);
  fma_nv : cover property (sample_i && fma_op && nv);
  fma_of : cover property (sample_i && fma_op && of);
  fma_uf : cover property (sample_i && fma_op && uf);
  fma_nx : cover property (sample_i && fma_op && nx);
  div_nv : cover property (sample_i && div_op && nv);
  div_dz : cover property (sample_i && div_op && dz);
  div_of : cover property (sample_i && div_op && of);
  div_uf : cover property (sample_i && div_op && uf);
  div_nx : cover property (sample_i && div_op && nx);
  sqrt_nv : cover property (sample_i && sqrt_op && nv);
  sqrt_nx : cover property (sample_i && sqrt_op && nx);
  minmax_nv : cover property (sample_i && minmax_op && nv);
  compare_nv : cover property (sample_i && compare_op && nv);
  to_int_nv : cover property (sample_i && to_int_op && nv);
  to_int_nx : cover property (sample_i && to_int_op && nx);
  from_int_nx : cover property (sample_i && from_int_op && nx);

  // Subnormal results and tininess after rounding
  logic subnormal_result;
  logic min_normal_result;
  logic a_nan;
  logic b_nan;
  logic a_finite_nonzero;
  logic zero_times_inf;

  assign subnormal_result = result_kind == KIND_SUBNORMAL;
  assign min_normal_result = result_i[30:0] == MIN_NORMAL;
  assign a_nan = a_kind inside {KIND_SIGNALING, KIND_QUIET};
  assign b_nan = b_kind inside {KIND_SIGNALING, KIND_QUIET};
  assign a_finite_nonzero = a_kind inside {KIND_SUBNORMAL, KIND_NORMAL};
  assign zero_times_inf = (a_kind == KIND_ZERO && b_kind == KIND_INF) ||
      (a_kind == KIND_INF && b_kind == KIND_ZERO);

  add_subnormal_result : cover property (sample_i && add_op && subnormal_result);
  mul_subnormal_result : cover property (sample_i && mul_op && subnormal_result);
  fma_subnormal_result : cover property (sample_i && fma_op && subnormal_result);
  div_subnormal_result : cover property (sample_i && div_op && subnormal_result);
  mul_subnormal_exact : cover property (sample_i && mul_op && subnormal_result && !nx);
  mul_min_normal_uf : cover property (sample_i && mul_op && min_normal_result && uf);
  mul_min_normal_no_uf : cover property (sample_i && mul_op && min_normal_result && nx && !uf);

  // FMA shapes
  fma_cancellation_cover : cover property (sample_i && fma_cancellation);
  fma_exact_zero : cover property (sample_i && fma_cancellation && result_kind == KIND_ZERO);
  fma_addend_far_above_cover : cover property (sample_i && fma_addend_far_above);
  fma_addend_far_below_cover : cover property (sample_i && fma_addend_far_below);
  fma_zero_times_inf_quiet : cover property (sample_i && fma_op && zero_times_inf && nv &&
      c_kind == KIND_QUIET);

  // Signed zeros, NaN operands and conversion limits
  add_exact_zero_rdn : cover property (sample_i && add_op && rm_i == RM_RDN && a_finite_nonzero &&
      result_i == 32'h8000_0000);
  add_exact_zero_other : cover property (sample_i && add_op && rm_i != RM_RDN &&
      a_finite_nonzero && result_i == 32'h0000_0000);
  sign_nan_operand : cover property (sample_i && sign_op && a_nan);
  minmax_one_nan : cover property (sample_i && minmax_op && a_nan != b_nan);
  minmax_both_nan : cover property (sample_i && minmax_op && a_nan && b_nan);
  minmax_opposite_zeros : cover property (sample_i && minmax_op && a_kind == KIND_ZERO &&
      b_kind == KIND_ZERO && a_i[31] != b_i[31]);
  to_int_above_range : cover property (sample_i && to_int_op && nv && !a_i[31] && !a_nan);
  to_int_below_range : cover property (sample_i && to_int_op && nv && a_i[31] && !a_nan);
  to_unsigned_negative_to_zero : cover property (sample_i && op_i == FPU_CVT_WU_S && a_i[31] &&
      a_finite_nonzero && result_i == '0 && flags_i == 5'b00001);
endmodule

// Protocol events at the unit's ports
module ams_fpu_port_cover
  import ams_fpu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,
    input logic valid_ex_i,
    input logic valid_wb_o,
    input logic iter_start_i,
    input logic iter_abort_i,
    input logic iter_busy_o,
    input logic iter_done_o
);
  localparam int unsigned ITER_CYCLES = 17;

  logic started;
  logic aborted;

  assign started = iter_start_i && en_i && !iter_abort_i;
  assign aborted = iter_abort_i && en_i;

  // Enabled cycles since the start, for the cycle of an abort
  logic running_q;
  logic [4:0] enabled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      enabled_q <= '0;
    end else if (en_i) begin
      if (iter_abort_i) begin
        running_q <= 1'b0;
      end else if (iter_start_i) begin
        running_q <= 1'b1;
        enabled_q <= 5'd1;
      end else if (running_q) begin
        running_q <= enabled_q != 5'(ITER_CYCLES);
        enabled_q <= enabled_q + 5'd1;
      end
    end
  end

  logic [4:0] abort_cycle;

  covergroup cg_fpu_iter_abort;
    abort_cycle: coverpoint abort_cycle {bins cycle[] = {[0 : ITER_CYCLES]};}
  endgroup

  cg_fpu_iter_abort iter_abort = new();

  always @(posedge clk_i) begin
    if (rst_ni && aborted && (running_q || iter_start_i)) begin
      abort_cycle = running_q ? enabled_q : 5'd0;
      iter_abort.sample();
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Pipelined stream
  logic taken_ex;

  assign taken_ex = valid_ex_i && en_i;

  ex_frozen : cover property (valid_ex_i && !en_i);
  wb_frozen : cover property (valid_wb_o && !en_i);
  back_to_back : cover property (taken_ex ##1 taken_ex ##1 taken_ex);
  frozen_between : cover property (taken_ex ##1 !en_i ##1 taken_ex ##1 valid_wb_o && en_i);

  // Iterative unit
  start_frozen : cover property (iter_start_i && !iter_abort_i && !en_i);
  done_frozen : cover property (iter_done_o && !en_i);
  abort_at_start : cover property (iter_start_i && aborted);
  abort_when_done : cover property (iter_done_o && aborted);
  restart_after_abort : cover property ((iter_busy_o && aborted) ##1 started);
  pipelined_beside_iter : cover property (iter_busy_o && valid_wb_o && en_i);
  done_seventeen_after_start : cover property (started ##1 (en_i && !iter_abort_i) [* 16] ##1
      iter_done_o);
endmodule

bind ams_fpu ams_fpu_port_cover u_port_cover (.*);
