// Single-precision FPU on integer registers. Every op but fdiv.s and fsqrt.s
// runs in three stages: EX unpacks the operands, forms the product in
// carry-save form and aligns the addend, MEM adds them and counts the leading
// zeros, and WB normalizes, rounds and packs. Additions are products with
// 1.0, and the integer conversions share the aligner and the adder's
// normalization. Divide and square root run in their own iterative unit.
module ams_fpu
  import ams_fpu_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              en_i,
    input  logic              valid_ex_i,
    input  fpu_op_e           op_ex_i,
    input  fpu_rm_e           rm_ex_i,
    input  logic       [31:0] a_ex_i,
    input  logic       [31:0] b_ex_i,
    input  logic       [31:0] c_ex_i,
    output logic              valid_wb_o,
    output logic       [31:0] result_wb_o,
    output fpu_flags_t        flags_wb_o,
    input  logic              iter_start_i,
    input  logic              iter_sqrt_i,
    input  fpu_rm_e           iter_rm_i,
    input  logic       [31:0] iter_a_i,
    input  logic       [31:0] iter_b_i,
    input  logic              iter_abort_i,
    output logic              iter_busy_o,
    output logic              iter_done_o,
    output logic       [31:0] iter_result_o,
    output fpu_flags_t        iter_flags_o
);

  localparam int unsigned INT_W = 32;
  localparam logic signed [FMA_EXP_W-1:0] BIAS = FMA_EXP_W'(EXP_BIAS);
  // Window bit 75 lies 29 places above bit 46, the product's leading bit
  localparam logic signed [FMA_EXP_W-1:0] WINDOW_TOP = FMA_EXP_W'(29);
  // Biased exponent of window bit 75 for an integer placed at the top (2^31)
  localparam logic signed [FMA_EXP_W-1:0] INT_TOP = FMA_EXP_W'(158);
  localparam logic signed [FMA_EXP_W-1:0] WINDOW_SHIFT_MAX = FMA_EXP_W'(FMA_WINDOW_W);
  localparam logic signed [FMA_EXP_W-1:0] EXP_OVERFLOW = FMA_EXP_W'(EXP_MAX);
  localparam logic [SIG_W-1:0] SIG_ONE = {1'b1, {MAN_W{1'b0}}};
  localparam fp_class_t CLASS_ONE = '{normal: 1'b1, default: 1'b0};

  typedef struct packed {
    logic [FMA_SUM_W-1:0]        product_sum;
    logic [FMA_SUM_W-1:0]        product_carry;
    logic [FMA_SUM_W-1:0]        addend;
    logic                        carry_in;
    logic                        sticky;
    logic signed [FMA_EXP_W-1:0] exponent;       // biased exponent of window bit 75
    logic                        product_sign;
    logic                        addend_sign;
    logic                        zero_sign;
    fpu_rm_e                     rm;
    logic                        direct;
    logic [31:0]                 direct_result;
    fpu_flags_t                  direct_flags;
    logic                        to_int;
    logic                        to_unsigned;
    logic                        nan;
    logic                        too_large;
  } ex_mem_t;

  typedef struct packed {
    logic [FMA_WINDOW_W-1:0] magnitude;
    logic                    sticky;
    logic [FMA_SHIFT_W-1:0]  shift;
    logic [EXP_W-1:0]        exponent;
    logic                    overflow;
    logic                    exponent_zero;
    logic                    sign;
    fpu_rm_e                 rm;
    logic                    direct;
    logic [31:0]             direct_result;
    fpu_flags_t              direct_flags;
  } mem_wb_t;

  ex_mem_t ex_mem;
  ex_mem_t ex_mem_q;
  mem_wb_t mem_wb;
  mem_wb_t mem_wb_q;
  logic    valid_mem_q;
  logic    valid_wb_q;

  // EX

  // Op groups
  logic op_addsub;
  logic op_mul;
  logic op_product;
  logic op_from_int;
  logic op_to_int;
  logic op_compare;
  logic negate_product;
  logic negate_addend;

  always_comb begin
    op_addsub = 1'b0;
    op_mul = 1'b0;
    op_product = 1'b0;
    op_from_int = 1'b0;
    op_to_int = 1'b0;
    op_compare = 1'b0;
    negate_product = 1'b0;
    negate_addend = 1'b0;
    unique case (op_ex_i)
      FPU_ADD: begin
        op_addsub  = 1'b1;
        op_product = 1'b1;
      end
      FPU_SUB: begin
        op_addsub = 1'b1;
        op_product = 1'b1;
        negate_addend = 1'b1;
      end
      FPU_MUL: begin
        op_mul = 1'b1;
        op_product = 1'b1;
      end
      FPU_MADD: op_product = 1'b1;
      FPU_MSUB: begin
        op_product = 1'b1;
        negate_addend = 1'b1;
      end
      FPU_NMSUB: begin
        op_product = 1'b1;
        negate_product = 1'b1;
      end
      FPU_NMADD: begin
        op_product = 1'b1;
        negate_product = 1'b1;
        negate_addend = 1'b1;
      end
      FPU_CVT_S_W, FPU_CVT_S_WU: op_from_int = 1'b1;
      FPU_CVT_W_S, FPU_CVT_WU_S: op_to_int = 1'b1;
      default: op_compare = 1'b1;
    endcase
  end

  // Unpack
  logic                        a_sign;
  logic signed [FMA_EXP_W-1:0] a_exponent;
  logic        [    SIG_W-1:0] a_significand;
  fp_class_t                   a_class;
  logic                        b_sign;
  logic signed [FMA_EXP_W-1:0] b_exponent;
  logic        [    SIG_W-1:0] b_significand;
  fp_class_t                   b_class;
  logic                        c_sign;
  logic signed [FMA_EXP_W-1:0] c_exponent;
  logic        [    SIG_W-1:0] c_significand;
  fp_class_t                   c_class;
  logic signed [FMA_EXP_W-1:0] a_norm_exponent;
  logic        [    SIG_W-1:0] a_norm_significand;
  logic signed [FMA_EXP_W-1:0] b_norm_exponent;
  logic        [    SIG_W-1:0] b_norm_significand;

  ams_fpu_unpack u_unpack_a (
      .value_i      (a_ex_i),
      .sign_o       (a_sign),
      .exponent_o   (a_exponent),
      .significand_o(a_significand),
      .class_o      (a_class)
  );

  ams_fpu_unpack u_unpack_b (
      .value_i      (b_ex_i),
      .sign_o       (b_sign),
      .exponent_o   (b_exponent),
      .significand_o(b_significand),
      .class_o      (b_class)
  );

  ams_fpu_unpack u_unpack_c (
      .value_i      (c_ex_i),
      .sign_o       (c_sign),
      .exponent_o   (c_exponent),
      .significand_o(c_significand),
      .class_o      (c_class)
  );

  ams_fpu_normalize u_normalize_a (
      .exponent_i   (a_exponent),
      .significand_i(a_significand),
      .exponent_o   (a_norm_exponent),
      .significand_o(a_norm_significand)
  );

  ams_fpu_normalize u_normalize_b (
      .exponent_i   (b_exponent),
      .significand_i(b_significand),
      .exponent_o   (b_norm_exponent),
      .significand_o(b_norm_significand)
  );

  // Product and addend operands
  logic        [    SIG_W-1:0] multiplier_significand;
  logic signed [FMA_EXP_W-1:0] multiplier_exponent;
  fp_class_t                   multiplier_class;
  logic        [    SIG_W-1:0] addend_significand;
  logic signed [FMA_EXP_W-1:0] addend_exponent;
  fp_class_t                   addend_class;
  logic                        addend_present;
  logic                        product_sign;
  logic                        addend_sign;
  logic                        product_zero;
  logic                        effective_subtraction;

  // An absent addend takes the place of a subnormal zero, which never moves
  // the window below the smallest subnormal.
  always_comb begin
    if (op_addsub) begin
      multiplier_significand = SIG_ONE;
      multiplier_exponent = BIAS;
      multiplier_class = CLASS_ONE;
      addend_significand = b_significand;
      addend_exponent = b_exponent;
      addend_class = b_class;
      addend_sign = b_sign ^ negate_addend;
    end else begin
      multiplier_significand = b_norm_significand;
      multiplier_exponent = b_norm_exponent;
      multiplier_class = b_class;
      addend_significand = op_mul ? '0 : c_significand;
      addend_exponent = op_mul ? FMA_EXP_W'(1) : c_exponent;
      addend_class = c_class;
      addend_sign = c_sign ^ negate_addend;
    end
  end

  assign addend_present = !op_mul;
  assign product_sign = a_sign ^ (b_sign && !op_addsub) ^ negate_product;
  assign product_zero = a_class.zero || multiplier_class.zero;
  assign effective_subtraction = op_product && addend_present && (product_sign != addend_sign);

  // Product rows
  logic [FMA_SUM_W-1:0] product_sum;
  logic [FMA_SUM_W-1:0] product_carry;

  ams_fpu_mul_tree u_mul_tree (
      .multiplicand_i(a_norm_significand),
      .multiplier_i  (multiplier_significand),
      .sum_o         (product_sum),
      .carry_o       (product_carry)
  );

  // Addend alignment. The addend starts at the window's top and moves right
  // by the exponent difference, so an addend larger than the whole product
  // stays at the top and the product shrinks to sticky bits below it.
  logic signed [  FMA_EXP_W-1:0] product_exponent;
  logic signed [  FMA_EXP_W-1:0] distance;
  logic                          addend_dominant;
  logic        [FMA_SHIFT_W-1:0] product_shift;
  logic signed [  FMA_EXP_W-1:0] product_top_exponent;

  assign product_exponent = a_norm_exponent + multiplier_exponent - BIAS;
  assign distance = product_exponent - addend_exponent + WINDOW_TOP;
  assign addend_dominant = product_zero || (distance <= 0);
  assign product_top_exponent = addend_dominant ? addend_exponent : product_exponent + WINDOW_TOP;

  always_comb begin
    if (addend_dominant) begin
      product_shift = '0;
    end else if (distance >= WINDOW_SHIFT_MAX) begin
      product_shift = FMA_SHIFT_W'(FMA_WINDOW_W);
    end else begin
      product_shift = distance[FMA_SHIFT_W-1:0];
    end
  end

  // Float to integer: the integer's unit bit goes to window bit 44
  logic signed [  FMA_EXP_W-1:0] int_distance;
  logic        [FMA_SHIFT_W-1:0] int_shift;

  assign int_distance = INT_TOP - a_norm_exponent;

  always_comb begin
    if (int_distance <= 0) begin
      int_shift = '0;
    end else if (int_distance >= WINDOW_SHIFT_MAX) begin
      int_shift = FMA_SHIFT_W'(FMA_WINDOW_W);
    end else begin
      int_shift = int_distance[FMA_SHIFT_W-1:0];
    end
  end

  logic [FMA_WINDOW_W-1:0] aligned;
  logic                    aligned_sticky;

  ams_fpu_align u_align (
      .significand_i(op_to_int ? a_norm_significand : addend_significand),
      .shift_i      (op_to_int ? int_shift : product_shift),
      .window_o     (aligned),
      .sticky_o     (aligned_sticky)
  );

  // Integer to float: the magnitude goes to the window's top as an
  // unnormalized significand
  logic             int_negative;
  logic [INT_W-1:0] int_magnitude;

  assign int_negative  = (op_ex_i == FPU_CVT_S_W) && a_ex_i[INT_W-1];
  assign int_magnitude = int_negative ? -a_ex_i : a_ex_i;

  // Special cases
  logic        special;
  logic [31:0] special_result;
  logic        special_invalid;
  logic        zero_sign;

  ams_fpu_special u_special (
      .multiplicand_class_i(a_class),
      .multiplier_class_i  (multiplier_class),
      .addend_class_i      (addend_class),
      .addend_present_i    (addend_present),
      .product_sign_i      (product_sign),
      .addend_sign_i       (addend_sign),
      .rm_i                (rm_ex_i),
      .special_o           (special),
      .result_o            (special_result),
      .invalid_o           (special_invalid),
      .zero_sign_o         (zero_sign)
  );

  // Sign injection, min, max, compares and fclass
  logic       [31:0] compare_result;
  fpu_flags_t        compare_flags;

  ams_fpu_compare u_compare (
      .op_i    (op_ex_i),
      .a_i     (a_ex_i),
      .b_i     (b_ex_i),
      .result_o(compare_result),
      .flags_o (compare_flags)
  );

  // EX to MEM
  always_comb begin
    ex_mem.product_sum   = op_product ? product_sum : '0;
    ex_mem.product_carry = op_product ? product_carry : '0;
    if (op_from_int) begin
      ex_mem.addend = {1'b0, int_magnitude, {(FMA_WINDOW_W - INT_W) {1'b0}}};
    end else begin
      ex_mem.addend = {1'b0, aligned} ^ {FMA_SUM_W{effective_subtraction}};
    end
    // The addend's bits below the window count as a borrow when subtracted
    ex_mem.carry_in = effective_subtraction && !aligned_sticky;
    ex_mem.sticky = !op_from_int && aligned_sticky;
    ex_mem.exponent = op_from_int ? INT_TOP : product_top_exponent;
    ex_mem.product_sign = op_from_int ? int_negative : op_to_int ? a_sign : product_sign;
    ex_mem.addend_sign = addend_sign;
    ex_mem.zero_sign = op_product && zero_sign;
    ex_mem.rm = rm_ex_i;
    ex_mem.direct = op_compare || (op_product && special);
    ex_mem.direct_result = op_compare ? compare_result : special_result;
    if (op_compare) begin
      ex_mem.direct_flags = compare_flags;
    end else begin
      ex_mem.direct_flags = '{nv: special_invalid, default: 1'b0};
    end
    ex_mem.to_int = op_to_int;
    ex_mem.to_unsigned = op_ex_i == FPU_CVT_WU_S;
    ex_mem.nan = is_nan(a_class);
    ex_mem.too_large = int_distance < 0;
  end

  // Stage registers

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_mem_q <= 1'b0;
      valid_wb_q  <= 1'b0;
    end else if (en_i) begin
      valid_mem_q <= valid_ex_i;
      valid_wb_q  <= valid_mem_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && valid_ex_i) begin
      ex_mem_q <= ex_mem;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && valid_mem_q) begin
      mem_wb_q <= mem_wb;
    end
  end

  // MEM

  logic [FMA_WINDOW_W-1:0] magnitude;
  logic                    negative;
  logic [ FMA_SHIFT_W-1:0] leading_zeros;

  ams_fpu_add u_add (
      .product_sum_i  (ex_mem_q.product_sum),
      .product_carry_i(ex_mem_q.product_carry),
      .addend_i       (ex_mem_q.addend),
      .carry_in_i     (ex_mem_q.carry_in),
      .magnitude_o    (magnitude),
      .negative_o     (negative),
      .leading_zeros_o(leading_zeros)
  );

  // Normalization amount, stopped at exponent 1 for a subnormal result
  logic signed [FMA_EXP_W-1:0] unbounded_exponent;
  logic                        normal;
  logic                        exact_zero;

  assign unbounded_exponent = ex_mem_q.exponent - FMA_EXP_W'(leading_zeros);
  assign normal = unbounded_exponent > 0;
  assign exact_zero = (magnitude == '0) && !ex_mem_q.sticky;

  logic       [31:0] int_result;
  fpu_flags_t        int_flags;

  ams_fpu_to_int u_to_int (
      .window_i   (ex_mem_q.addend[FMA_WINDOW_W-1:0]),
      .sticky_i   (ex_mem_q.sticky),
      .sign_i     (ex_mem_q.product_sign),
      .unsigned_i (ex_mem_q.to_unsigned),
      .nan_i      (ex_mem_q.nan),
      .too_large_i(ex_mem_q.too_large),
      .rm_i       (ex_mem_q.rm),
      .result_o   (int_result),
      .flags_o    (int_flags)
  );

  // MEM to WB
  always_comb begin
    mem_wb.magnitude = magnitude;
    mem_wb.sticky = ex_mem_q.sticky;
    mem_wb.shift = normal ? leading_zeros : FMA_SHIFT_W'(ex_mem_q.exponent - 1);
    mem_wb.exponent = normal ? unbounded_exponent[EXP_W-1:0] : '0;
    mem_wb.overflow = unbounded_exponent >= EXP_OVERFLOW;
    mem_wb.exponent_zero = unbounded_exponent == 0;
    mem_wb.sign = negative ? ex_mem_q.addend_sign : ex_mem_q.product_sign;
    mem_wb.rm = ex_mem_q.rm;
    mem_wb.direct = ex_mem_q.direct || ex_mem_q.to_int || exact_zero;
    if (ex_mem_q.direct) begin
      mem_wb.direct_result = ex_mem_q.direct_result;
      mem_wb.direct_flags  = ex_mem_q.direct_flags;
    end else if (ex_mem_q.to_int) begin
      mem_wb.direct_result = int_result;
      mem_wb.direct_flags  = int_flags;
    end else begin
      mem_wb.direct_result = {ex_mem_q.zero_sign, 31'b0};
      mem_wb.direct_flags  = '0;
    end
  end

  // WB

  logic [31:0] rounded_result;
  logic        rounded_overflow;
  logic        rounded_underflow;
  logic        rounded_inexact;

  ams_fpu_round u_round (
      .magnitude_i    (mem_wb_q.magnitude),
      .sticky_i       (mem_wb_q.sticky),
      .shift_i        (mem_wb_q.shift),
      .exponent_i     (mem_wb_q.exponent),
      .overflow_i     (mem_wb_q.overflow),
      .exponent_zero_i(mem_wb_q.exponent_zero),
      .sign_i         (mem_wb_q.sign),
      .rm_i           (mem_wb_q.rm),
      .result_o       (rounded_result),
      .overflow_o     (rounded_overflow),
      .underflow_o    (rounded_underflow),
      .inexact_o      (rounded_inexact)
  );

  assign valid_wb_o  = valid_wb_q;
  assign result_wb_o = mem_wb_q.direct ? mem_wb_q.direct_result : rounded_result;

  always_comb begin
    if (mem_wb_q.direct) begin
      flags_wb_o = mem_wb_q.direct_flags;
    end else begin
      flags_wb_o = '{
          of: rounded_overflow,
          uf: rounded_underflow,
          nx: rounded_inexact,
          default: 1'b0
      };
    end
  end

  // Divide and square root

  ams_fpu_divsqrt u_divsqrt (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .start_i (iter_start_i),
      .sqrt_i  (iter_sqrt_i),
      .rm_i    (iter_rm_i),
      .a_i     (iter_a_i),
      .b_i     (iter_b_i),
      .abort_i (iter_abort_i),
      .busy_o  (iter_busy_o),
      .done_o  (iter_done_o),
      .result_o(iter_result_o),
      .flags_o (iter_flags_o)
  );

endmodule
