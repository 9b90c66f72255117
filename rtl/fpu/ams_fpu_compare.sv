// Sign injection, minimum and maximum, comparisons and fclass.s, all in EX.
// One magnitude compare serves every op. Ordered below, -0 sorts under +0 as
// fmin.s and fmax.s need, and the IEEE comparisons treat both zeros as equal.
module ams_fpu_compare
  import ams_fpu_pkg::*;
(
    input  fpu_op_e           op_i,
    input  logic       [31:0] a_i,
    input  logic       [31:0] b_i,
    output logic       [31:0] result_o,
    output fpu_flags_t        flags_o
);

  fp32_t     a;
  fp32_t     b;
  fp_class_t a_class;
  fp_class_t b_class;
  logic      a_nan;
  logic      b_nan;
  logic      any_nan;
  logic      any_signaling;

  assign a = a_i;
  assign b = b_i;
  assign a_class = classify(a);
  assign b_class = classify(b);
  assign a_nan = is_nan(a_class);
  assign b_nan = is_nan(b_class);
  assign any_nan = a_nan || b_nan;
  assign any_signaling = a_class.signaling_nan || b_class.signaling_nan;

  // Ordering of two numbers
  logic magnitude_less;
  logic magnitude_equal;
  logic both_zero;
  logic ordered_less;
  logic equal;
  logic less;

  assign magnitude_less = a_i[30:0] < b_i[30:0];
  assign magnitude_equal = a_i[30:0] == b_i[30:0];
  assign both_zero = a_class.zero && b_class.zero;

  always_comb begin
    if (a.sign != b.sign) begin
      ordered_less = a.sign;
    end else if (a.sign) begin
      ordered_less = !magnitude_less && !magnitude_equal;
    end else begin
      ordered_less = magnitude_less;
    end
  end

  assign equal = !any_nan && ((a_i == b_i) || both_zero);
  assign less  = !any_nan && ordered_less && !both_zero;

  // Minimum and maximum
  logic [31:0] minimum;
  logic [31:0] maximum;

  always_comb begin
    if (a_nan && b_nan) begin
      minimum = CANONICAL_NAN;
      maximum = CANONICAL_NAN;
    end else if (a_nan) begin
      minimum = b_i;
      maximum = b_i;
    end else if (b_nan) begin
      minimum = a_i;
      maximum = a_i;
    end else begin
      minimum = ordered_less ? a_i : b_i;
      maximum = ordered_less ? b_i : a_i;
    end
  end

  // Class mask
  logic [9:0] class_mask;

  always_comb begin
    class_mask = '0;
    class_mask[CLASS_NEG_INF] = a.sign && a_class.infinity;
    class_mask[CLASS_NEG_NORMAL] = a.sign && a_class.normal;
    class_mask[CLASS_NEG_SUBNORMAL] = a.sign && a_class.subnormal;
    class_mask[CLASS_NEG_ZERO] = a.sign && a_class.zero;
    class_mask[CLASS_POS_ZERO] = !a.sign && a_class.zero;
    class_mask[CLASS_POS_SUBNORMAL] = !a.sign && a_class.subnormal;
    class_mask[CLASS_POS_NORMAL] = !a.sign && a_class.normal;
    class_mask[CLASS_POS_INF] = !a.sign && a_class.infinity;
    class_mask[CLASS_SIGNALING_NAN] = a_class.signaling_nan;
    class_mask[CLASS_QUIET_NAN] = a_class.quiet_nan;
  end

  // Result by op
  always_comb begin
    result_o = '0;
    flags_o  = '0;
    unique case (op_i)
      FPU_SGNJ:  result_o = {b.sign, a_i[30:0]};
      FPU_SGNJN: result_o = {!b.sign, a_i[30:0]};
      FPU_SGNJX: result_o = {a.sign ^ b.sign, a_i[30:0]};
      FPU_MIN: begin
        result_o   = minimum;
        flags_o.nv = any_signaling;
      end
      FPU_MAX: begin
        result_o   = maximum;
        flags_o.nv = any_signaling;
      end
      FPU_EQ: begin
        result_o   = 32'(equal);
        flags_o.nv = any_signaling;
      end
      FPU_LT: begin
        result_o   = 32'(less);
        flags_o.nv = any_nan;
      end
      FPU_LE: begin
        result_o   = 32'(less || equal);
        flags_o.nv = any_nan;
      end
      FPU_CLASS: result_o = 32'(class_mask);
      default:   ;
    endcase
  end

endmodule
