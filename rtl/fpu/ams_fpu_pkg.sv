// Shared definitions of the floating-point unit
package ams_fpu_pkg;

  // binary32 fields
  localparam int unsigned EXP_W = 8;
  localparam int unsigned MAN_W = 23;
  localparam int unsigned SIG_W = MAN_W + 1;  // with the hidden bit
  localparam int unsigned EXP_BIAS = 127;
  localparam logic [EXP_W-1:0] EXP_MAX = 8'hFF;
  localparam logic [31:0] CANONICAL_NAN = 32'h7FC0_0000;

  typedef struct packed {
    logic             sign;
    logic [EXP_W-1:0] exponent;
    logic [MAN_W-1:0] mantissa;
  } fp32_t;

  // Operations of the unit. Every one but FPU_DIV and FPU_SQRT runs in the
  // three pipelined stages (EX, MEM, WB).
  typedef enum logic [4:0] {
    FPU_ADD      = 5'd0,
    FPU_SUB      = 5'd1,
    FPU_MUL      = 5'd2,
    FPU_MADD     = 5'd3,
    FPU_MSUB     = 5'd4,
    FPU_NMSUB    = 5'd5,
    FPU_NMADD    = 5'd6,
    FPU_SGNJ     = 5'd7,
    FPU_SGNJN    = 5'd8,
    FPU_SGNJX    = 5'd9,
    FPU_MIN      = 5'd10,
    FPU_MAX      = 5'd11,
    FPU_EQ       = 5'd12,
    FPU_LT       = 5'd13,
    FPU_LE       = 5'd14,
    FPU_CLASS    = 5'd15,
    FPU_CVT_W_S  = 5'd16,
    FPU_CVT_WU_S = 5'd17,
    FPU_CVT_S_W  = 5'd18,
    FPU_CVT_S_WU = 5'd19,
    FPU_DIV      = 5'd20,
    FPU_SQRT     = 5'd21
  } fpu_op_e;

  // Rounding mode as the instruction's rm field encodes it. The unit only
  // ever sees the five modes: ID replaces RM_DYN by frm.
  typedef enum logic [2:0] {
    RM_RNE = 3'd0,
    RM_RTZ = 3'd1,
    RM_RDN = 3'd2,
    RM_RUP = 3'd3,
    RM_RMM = 3'd4,
    RM_DYN = 3'd7
  } fpu_rm_e;

  // Accrued exception flags in fflags bit order (NV is bit 4)
  typedef struct packed {
    logic nv;  // invalid operation
    logic dz;  // divide by zero
    logic of;  // overflow
    logic uf;  // underflow
    logic nx;  // inexact
  } fpu_flags_t;

  localparam int unsigned FFLAGS_W = 5;
  localparam int unsigned FRM_W = 3;

  // fclass.s result bits
  localparam int unsigned CLASS_NEG_INF = 0;
  localparam int unsigned CLASS_NEG_NORMAL = 1;
  localparam int unsigned CLASS_NEG_SUBNORMAL = 2;
  localparam int unsigned CLASS_NEG_ZERO = 3;
  localparam int unsigned CLASS_POS_ZERO = 4;
  localparam int unsigned CLASS_POS_SUBNORMAL = 5;
  localparam int unsigned CLASS_POS_NORMAL = 6;
  localparam int unsigned CLASS_POS_INF = 7;
  localparam int unsigned CLASS_SIGNALING_NAN = 8;
  localparam int unsigned CLASS_QUIET_NAN = 9;

  // Operand classes
  typedef struct packed {
    logic zero;
    logic subnormal;
    logic normal;
    logic infinity;
    logic signaling_nan;
    logic quiet_nan;
  } fp_class_t;

  function automatic fp_class_t classify(fp32_t value);
    fp_class_t cls;
    logic exponent_zero;
    logic exponent_ones;
    logic mantissa_zero;
    exponent_zero = value.exponent == '0;
    exponent_ones = value.exponent == EXP_MAX;
    mantissa_zero = value.mantissa == '0;
    cls.zero = exponent_zero && mantissa_zero;
    cls.subnormal = exponent_zero && !mantissa_zero;
    cls.normal = !exponent_zero && !exponent_ones;
    cls.infinity = exponent_ones && mantissa_zero;
    cls.signaling_nan = exponent_ones && !mantissa_zero && !value.mantissa[MAN_W-1];
    cls.quiet_nan = exponent_ones && value.mantissa[MAN_W-1];
    return cls;
  endfunction

  function automatic logic is_nan(fp_class_t cls);
    return cls.signaling_nan || cls.quiet_nan;
  endfunction

  // Fused multiply-add datapath. The sum window holds the aligned addend at
  // its top 24 bits and the 48-bit product at its bottom, and one more bit
  // carries the sign of an effective subtraction.
  localparam int unsigned FMA_WINDOW_W = 76;
  localparam int unsigned FMA_SUM_W = FMA_WINDOW_W + 1;
  localparam int unsigned FMA_SHIFT_W = 7;
  localparam int unsigned FMA_EXP_W = 11;  // signed exponent arithmetic

  function automatic logic round_up(fpu_rm_e rm, logic sign, logic lsb, logic guard, logic sticky);
    unique case (rm)
      RM_RNE:  return guard && (sticky || lsb);
      RM_RDN:  return sign && (guard || sticky);
      RM_RUP:  return !sign && (guard || sticky);
      RM_RMM:  return guard;
      default: return 1'b0;
    endcase
  endfunction

endpackage
