/* Single-precision arithmetic of the reference model, on raw binary32 patterns */
#ifndef AMS_MODEL_FPU_H
#define AMS_MODEL_FPU_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Operation numbers, equal to fpu_op_e of ams_fpu_pkg */
enum ams_model_fpu_op {
  AMS_FPU_ADD = 0,
  AMS_FPU_SUB = 1,
  AMS_FPU_MUL = 2,
  AMS_FPU_MADD = 3,
  AMS_FPU_MSUB = 4,
  AMS_FPU_NMSUB = 5,
  AMS_FPU_NMADD = 6,
  AMS_FPU_SGNJ = 7,
  AMS_FPU_SGNJN = 8,
  AMS_FPU_SGNJX = 9,
  AMS_FPU_MIN = 10,
  AMS_FPU_MAX = 11,
  AMS_FPU_EQ = 12,
  AMS_FPU_LT = 13,
  AMS_FPU_LE = 14,
  AMS_FPU_CLASS = 15,
  AMS_FPU_CVT_W_S = 16,
  AMS_FPU_CVT_WU_S = 17,
  AMS_FPU_CVT_S_W = 18,
  AMS_FPU_CVT_S_WU = 19,
  AMS_FPU_DIV = 20,
  AMS_FPU_SQRT = 21,
  AMS_FPU_OP_COUNT = 22
};

/* Rounding modes as the rm field encodes them */
enum ams_model_fpu_rm {
  AMS_FPU_RNE = 0,
  AMS_FPU_RTZ = 1,
  AMS_FPU_RDN = 2,
  AMS_FPU_RUP = 3,
  AMS_FPU_RMM = 4
};

/* Flags in fflags bit order */
#define AMS_FPU_NX 0x01u
#define AMS_FPU_UF 0x02u
#define AMS_FPU_OF 0x04u
#define AMS_FPU_DZ 0x08u
#define AMS_FPU_NV 0x10u

#define AMS_FPU_CANONICAL_NAN 0x7FC00000u

/* One operation: a = rs1, b = rs2, c = rs3 (operands an operation does not
   read are ignored). An operation that rounds needs one of the five modes in
   rm, since the caller resolves the dynamic mode, and the others ignore rm.
   An unknown op, or a rounding op with any other rm, returns 0 and sets
   *flags to 0xFFFFFFFF. Otherwise *flags receives exactly the flags the
   operation raises (bits 4:0). Integer results (compares, fclass, fcvt.w and
   fcvt.wu) come back as the 32-bit register value. */
uint32_t ams_model_fpu_op(int op, int rm, uint32_t a, uint32_t b, uint32_t c, uint32_t *flags);

#ifdef __cplusplus
}
#endif

#endif
