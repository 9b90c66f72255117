#!/usr/bin/env python3
"""Check the model's single-precision arithmetic against Berkeley SoftFloat.

SoftFloat comes through the softfloatpy binding, which is built with SoftFloat's
RISC-V specialization: every NaN result is the canonical 0x7FC00000, no payload
propagates, and conversions to integer saturate as the RISC-V tables say. The
script checks that at start-up, sets tininess after rounding, and then compares
result and flags of every case. SoftFloat has no sign injection, fmin, fmax or
fclass, so those references are written here from the FPU specification, on
SoftFloat's NaN tests and quiet compare.
"""

import argparse
import ctypes
import random
import sys

import softfloatpy as sf

OPS = [
    "fadd", "fsub", "fmul", "fmadd", "fmsub", "fnmsub", "fnmadd", "fsgnj", "fsgnjn", "fsgnjx",
    "fmin", "fmax", "feq", "flt", "fle", "fclass", "fcvt.w.s", "fcvt.wu.s", "fcvt.s.w",
    "fcvt.s.wu", "fdiv", "fsqrt",
]
OP = {name: number for number, name in enumerate(OPS)}
ROUNDING_OPS = {"fadd", "fsub", "fmul", "fmadd", "fmsub", "fnmsub", "fnmadd", "fcvt.w.s",
                "fcvt.wu.s", "fcvt.s.w", "fcvt.s.wu", "fdiv", "fsqrt"}
FMA_OPS = {"fmadd", "fmsub", "fnmsub", "fnmadd"}
ONE_OPERAND = {"fclass", "fcvt.w.s", "fcvt.wu.s", "fcvt.s.w", "fcvt.s.wu", "fsqrt"}
MODES = ["rne", "rtz", "rdn", "rup", "rmm"]

SIGN = 0x80000000
CANONICAL_NAN = 0x7FC00000
NV = 0x10

SPECIALS = [
    0x00000000, 0x80000000,  # zeros
    0x7F800000, 0xFF800000,  # infinities
    0x7FC00000, 0xFFC00000, 0x7FC01234, 0xFFFFFFFF,  # quiet NaNs
    0x7F800001, 0xFF800001, 0x7FA00000, 0xFFBFFFFF,  # signaling NaNs
    0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF,  # smallest and largest subnormals
    0x00800000, 0x80800000, 0x7F7FFFFF, 0xFF7FFFFF,  # smallest and largest normals
    0x3F800000, 0xBF800000, 0x3F000000, 0x40000000, 0x3FFFFFFF, 0x00000003,
]


def to_f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def from_f32(value):
    return int.from_bytes(value.to_bytes(), "big")


def negate(bits):
    return bits ^ SIGN


# References

def sign_injection(name, a, b):
    if name == "fsgnj":
        return (a & ~SIGN) | (b & SIGN), 0
    if name == "fsgnjn":
        return (a & ~SIGN) | (~b & SIGN), 0
    return a ^ (b & SIGN), 0


def min_max(name, a, b):
    x, y = to_f32(a), to_f32(b)
    flags = NV if sf.f32_is_signaling_nan(x) or sf.f32_is_signaling_nan(y) else 0
    if sf.f32_is_nan(x) and sf.f32_is_nan(y):
        return CANONICAL_NAN, flags
    if sf.f32_is_nan(x):
        return b, flags
    if sf.f32_is_nan(y):
        return a, flags

    # -0 below +0
    if (a | b) & 0x7FFFFFFF == 0:
        negative, positive = (a, b) if a & SIGN else (b, a)
        return (negative if name == "fmin" else positive), flags
    a_below = sf.f32_lt_quiet(x, y)
    if name == "fmin":
        return (a if a_below else b), flags
    return (b if a_below else a), flags


def classify(a):
    x = to_f32(a)
    negative = bool(a & SIGN)
    exponent = (a >> 23) & 0xFF
    if sf.f32_is_signaling_nan(x):
        bit = 8
    elif sf.f32_is_nan(x):
        bit = 9
    elif sf.f32_is_inf(x):
        bit = 0 if negative else 7
    elif a & 0x7FFFFFFF == 0:
        bit = 3 if negative else 4
    elif exponent == 0:
        bit = 2 if negative else 5
    else:
        bit = 1 if negative else 6
    return 1 << bit, 0


def reference(name, rm, a, b, c):
    if name in ("fsgnj", "fsgnjn", "fsgnjx"):
        return sign_injection(name, a, b)
    if name in ("fmin", "fmax"):
        return min_max(name, a, b)
    if name == "fclass":
        return classify(a)

    sf.set_rounding_mode(sf.RoundingMode(rm if name in ROUNDING_OPS else 0))
    sf.set_exception_flags(0)
    if name == "fadd":
        result = from_f32(sf.f32_add(to_f32(a), to_f32(b)))
    elif name == "fsub":
        result = from_f32(sf.f32_sub(to_f32(a), to_f32(b)))
    elif name == "fmul":
        result = from_f32(sf.f32_mul(to_f32(a), to_f32(b)))
    elif name == "fdiv":
        result = from_f32(sf.f32_div(to_f32(a), to_f32(b)))
    elif name == "fsqrt":
        result = from_f32(sf.f32_sqrt(to_f32(a)))
    elif name in FMA_OPS:
        # the negations are exact, so they go onto the operands
        if name in ("fnmsub", "fnmadd"):
            a = negate(a)
        if name in ("fmsub", "fnmadd"):
            c = negate(c)
        result = from_f32(sf.f32_mul_add(to_f32(a), to_f32(b), to_f32(c)))
    elif name == "feq":
        result = int(sf.f32_eq(to_f32(a), to_f32(b)))
    elif name == "flt":
        result = int(sf.f32_lt(to_f32(a), to_f32(b)))
    elif name == "fle":
        result = int(sf.f32_le(to_f32(a), to_f32(b)))
    elif name == "fcvt.w.s":
        result = sf.f32_to_i32(to_f32(a), sf.RoundingMode(rm), True).to_int() & 0xFFFFFFFF
    elif name == "fcvt.wu.s":
        result = sf.f32_to_ui32(to_f32(a), sf.RoundingMode(rm), True).to_int()
    elif name == "fcvt.s.w":
        signed = a - (1 << 32) if a & SIGN else a
        result = from_f32(sf.i32_to_f32(sf.Int32.from_int(signed)))
    elif name == "fcvt.s.wu":
        result = from_f32(sf.ui32_to_f32(sf.UInt32.from_int(a)))
    else:
        raise ValueError(name)
    return result, sf.get_exception_flags()


def check_setup():
    """Fail unless the binding behaves as RISC-V asks for"""
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    if sf.get_tininess_mode() != sf.TininessMode.AFTER_ROUNDING:
        sys.exit("softfloat_check: tininess after rounding cannot be set")
    modes = ["NEAR_EVEN", "MIN_MAG", "MIN", "MAX", "NEAR_MAX_MAG"]
    if [int(sf.RoundingMode[mode]) for mode in modes] != [0, 1, 2, 3, 4]:
        sys.exit("softfloat_check: rounding mode numbering differs from rm")
    flags = {"INEXACT": 0x01, "UNDERFLOW": 0x02, "OVERFLOW": 0x04, "INFINITE": 0x08, "INVALID": 0x10}
    for name, value in flags.items():
        if int(sf.ExceptionFlag[name]) != value:
            sys.exit("softfloat_check: exception flags differ from the fflags order")
    probes = [
        (("fadd", 0, 0x7FC01234, 0x3F800000, 0), (CANONICAL_NAN, 0)),
        (("fmul", 0, 0x7F801234, 0x3F800000, 0), (CANONICAL_NAN, NV)),
        (("fmadd", 0, 0x00000000, 0x7F800000, 0x7FC00000), (CANONICAL_NAN, NV)),
        (("fcvt.w.s", 0, 0xFFC00000, 0, 0), (0x7FFFFFFF, NV)),
        (("fcvt.wu.s", 1, 0xBE99999A, 0, 0), (0, 0x01)),
        (("fmul", 0, 0x00800000, 0x3F7FFFFF, 0), (0x00800000, 0x03)),
        (("fmul", 0, 0x3F7FFFFE, 0x00800001, 0), (0x00800000, 0x01)),
    ]
    for arguments, expected in probes:
        got = reference(*arguments)
        if got != expected:
            sys.exit(f"softfloat_check: SoftFloat gives {got} for {arguments}, RISC-V {expected}")


# Operand generators

def random_float(rng, exponent=None, sign=None):
    if exponent is None:
        exponent = rng.randrange(256)
    exponent = max(0, min(255, exponent))
    if sign is None:
        sign = rng.randrange(2)
    style = rng.randrange(8)
    if style == 0:
        mantissa = 0
    elif style == 1:
        mantissa = 0x7FFFFF - rng.randrange(4)
    elif style == 2:
        mantissa = 1 << rng.randrange(23) | rng.randrange(2)
    elif style == 3:
        mantissa = rng.getrandbits(23) & ~((1 << rng.randrange(23)) - 1)
    else:
        mantissa = rng.getrandbits(23)
    return sign << 31 | exponent << 23 | mantissa


def random_operand(rng):
    choice = rng.randrange(16)
    if choice < 5:
        return rng.getrandbits(32)
    if choice == 5:
        return rng.choice(SPECIALS)
    if choice == 6:
        return random_float(rng, exponent=rng.randrange(3))
    if choice == 7:
        return random_float(rng, exponent=rng.randrange(250, 256))
    return random_float(rng, exponent=rng.randrange(97, 158))


def nearby(rng, bits):
    """bits moved by a few units in the last place, sign kept"""
    magnitude = (bits & 0x7FFFFFFF) + rng.randrange(-3, 4)
    return (bits & SIGN) | max(0, min(0x7F7FFFFF, magnitude))


def exponent_of(bits):
    return (bits >> 23) & 0xFF


def operands_add(rng):
    a = random_operand(rng)
    kind = rng.randrange(4)
    if kind == 0:
        return a, random_operand(rng), 0
    if kind == 1:
        return a, nearby(rng, a ^ (SIGN * rng.randrange(2))), 0
    return a, random_float(rng, exponent_of(a) + rng.randrange(-30, 31)), 0


def operands_mul(rng):
    if rng.randrange(4) == 0:
        return random_operand(rng), random_operand(rng), 0

    # exponents that put the product near the subnormal range, 1 or overflow
    target = rng.choice([rng.randrange(-30, 2), rng.randrange(100, 155), rng.randrange(250, 260)])
    a_exponent = rng.randrange(0, 255)
    return random_float(rng, a_exponent), random_float(rng, target - a_exponent + 127), 0


def operands_fma(rng, rm):
    a, b, _ = operands_mul(rng)
    kind = rng.randrange(4)
    if kind == 0:
        return a, b, random_operand(rng)
    if kind == 1:
        sf.set_rounding_mode(sf.RoundingMode(rm))
        product = from_f32(sf.f32_mul(to_f32(a), to_f32(b)))
        if product & 0x7FFFFFFF >= 0x7F800000:
            return a, b, random_operand(rng)

        # cancellation against the rounded product
        return a, b, nearby(rng, negate(product))
    product_exponent = exponent_of(a) + exponent_of(b) - 127
    return a, b, random_float(rng, product_exponent + rng.randrange(-30, 31))


def operands_div(rng):
    if rng.randrange(4) == 0:
        return random_operand(rng), random_operand(rng), 0
    target = rng.choice([rng.randrange(-30, 2), rng.randrange(100, 155), rng.randrange(250, 260)])
    b_exponent = rng.randrange(0, 255)
    return random_float(rng, target + b_exponent - 127), random_float(rng, b_exponent), 0


def operands_compare(rng):
    a = random_operand(rng)
    kind = rng.randrange(4)
    if kind == 0:
        return a, a, 0
    if kind == 1:
        return a, nearby(rng, a ^ (SIGN * rng.randrange(2))), 0
    return a, random_operand(rng), 0


def operands_to_int(rng):
    if rng.randrange(4) == 0:
        return random_operand(rng), 0, 0

    # 2^-3 to 2^33, whole and half values often
    exponent = rng.randrange(124, 161)
    bits = random_float(rng, exponent)
    if rng.randrange(2):
        fraction_bits = max(0, 150 - exponent)
        bits &= ~((1 << max(0, fraction_bits - 1)) - 1)
    return bits, 0, 0


def operands_from_int(rng):
    width = rng.randrange(33)
    value = rng.getrandbits(width) if width else 0
    if rng.randrange(3) == 0:
        value = (-value) & 0xFFFFFFFF
    return value, 0, 0


def random_operands(rng, name, rm):
    if name in ("fadd", "fsub"):
        return operands_add(rng)
    if name == "fmul":
        return operands_mul(rng)
    if name in FMA_OPS:
        return operands_fma(rng, rm)
    if name == "fdiv":
        return operands_div(rng)
    if name == "fsqrt":
        return random_operand(rng) & (0xFFFFFFFF if rng.randrange(4) == 0 else 0x7FFFFFFF), 0, 0
    if name in ("fcvt.w.s", "fcvt.wu.s"):
        return operands_to_int(rng)
    if name in ("fcvt.s.w", "fcvt.s.wu"):
        return operands_from_int(rng)
    return operands_compare(rng)


# Directed cases: each runs in every mode, with its sign-flipped forms for the
# two-operand arithmetic

HALFWAY = {
    "fadd": [(0x3F800000, 0x33800000), (0x3F800001, 0x33800000), (0x4B7FFFFF, 0x3F000000),
             (0x00000001, 0x00000002), (0x7F7FFFFF, 0x73000000), (0x7F7FFFFF, 0x72FFFFFF),
             (0x3F800000, 0xB3800000), (0x3F800000, 0xB3000000)],
    "fmul": [(0x3F800800, 0x3F800800), (0x00000003, 0x3F000000), (0x00000001, 0x3F000000),
             (0x00800000, 0x3F7FFFFF), (0x00FFFFFF, 0x3F000000), (0x0FFFFFFF, 0x0FFFFFFF),
             (0x7F7FFFFF, 0x3F800001), (0x1F800001, 0x1F800001), (0x00800001, 0x3F7FFFFF),
             (0x20000000, 0x1F000000), (0x20000001, 0x1F7FFFFF)],
    "fdiv": [(0x00000003, 0x40000000), (0x00000001, 0x40000000), (0x3F800000, 0x40400000),
             (0x00800000, 0x3F800001), (0x7F7FFFFF, 0x3F7FFFFF), (0x00FFFFFF, 0x40000000),
             (0x3F800000, 0x7F7FFFFF)],
    "fsqrt": [(0x3F800001,), (0x00000001,), (0x007FFFFF,), (0x7F7FFFFF,), (0x40000000,)],
    "fcvt.w.s": [(0x3F000000,), (0x3FC00000,), (0x40200000,), (0x4EFFFFFF,), (0x4F000000,),
                 (0xCF000000,), (0xCF000001,), (0x3EFFFFFF,), (0x4B7FFFFF,)],
    "fcvt.wu.s": [(0x3F000000,), (0x3FC00000,), (0x40200000,), (0x4F7FFFFF,), (0x4F800000,),
                  (0xBF000000,), (0xBE99999A,), (0xBF800000,), (0xBF400000,)],
    "fcvt.s.w": [(0x01000001,), (0x01000003,), (0x7FFFFFFF,), (0x80000000,), (0x80000001,),
                 (0xFEFFFFFF,), (0x00FFFFFF,)],
    "fcvt.s.wu": [(0x01000001,), (0x01000003,), (0xFFFFFFFF,), (0x80000001,), (0xFFFFFF7F,),
                  (0xFFFFFF80,), (0xFFFFFF81,)],
}
FMA_DIRECTED = [
    # exact cancellation to zero, and to a few bits
    (0x3F800000, 0x3F800000, 0xBF800000),
    (0x3F800001, 0x3F800001, 0xBF800002),
    (0x3F800001, 0x3F7FFFFF, 0xBF800000),
    (0x3F800800, 0x3F800800, 0xBF801000),
    (0x00000000, 0x3F800000, 0x80000000),
    (0x80000000, 0x3F800000, 0x00000000),
    # product below the smallest subnormal next to a large addend
    (0x00000001, 0x00000001, 0x3F800000),
    (0x00000001, 0x00000001, 0x00000000),
    (0x00000001, 0x00000001, 0x80000001),
    (0x00800000, 0x3F000000, 0x80000001),
    # halfway after the add
    (0x3F800000, 0x3F800000, 0x33800000),
    (0x3F800000, 0x3F800001, 0x33800000),
    (0x7F7FFFFF, 0x3F800000, 0x73000000),
]


def directed_cases():
    for name in OPS:
        if name in FMA_OPS:
            for a in SPECIALS:
                for b in SPECIALS:
                    for c in SPECIALS:
                        yield name, a, b, c
            for a, b, c in FMA_DIRECTED:
                for signs in range(8):
                    yield (name, a ^ (SIGN if signs & 1 else 0), b ^ (SIGN if signs & 2 else 0),
                           c ^ (SIGN if signs & 4 else 0))
        elif name in ONE_OPERAND:
            for a in SPECIALS:
                yield name, a, 0, 0
        else:
            for a in SPECIALS:
                for b in SPECIALS:
                    yield name, a, b, 0

    for name, cases in HALFWAY.items():
        names = ["fadd", "fsub"] if name == "fadd" else [name]
        for case in cases:
            a, b = case[0], case[1] if len(case) > 1 else 0
            flips = [(0, 0), (SIGN, 0), (0, SIGN), (SIGN, SIGN)] if len(case) > 1 else [(0, 0)]
            for op_name in names:
                for flip_a, flip_b in flips:
                    yield op_name, a ^ flip_a, b ^ flip_b, 0


# Comparison

class Checker:
    def __init__(self, library, limit):
        self.model = ctypes.CDLL(library).ams_model_fpu_op
        self.model.restype = ctypes.c_uint32
        self.model.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_uint32, ctypes.c_uint32,
                               ctypes.c_uint32, ctypes.POINTER(ctypes.c_uint32)]
        self.flags = ctypes.c_uint32()
        self.flags_pointer = ctypes.byref(self.flags)
        self.limit = limit
        self.cases = 0
        self.mismatches = 0
        self.per_op = {name: 0 for name in OPS}

    def check(self, name, rm, a, b, c):
        model_result = self.model(OP[name], rm, a, b, c, self.flags_pointer)
        model_flags = self.flags.value
        expected_result, expected_flags = reference(name, rm, a, b, c)
        self.cases += 1
        self.per_op[name] += 1
        if model_result == expected_result and model_flags == expected_flags:
            return
        self.mismatches += 1
        if self.mismatches <= self.limit:
            print(f"MISMATCH {name} rm={MODES[rm] if rm < 5 else rm} a={a:08x} b={b:08x} c={c:08x}: "
                  f"model {model_result:08x} flags {model_flags:02x}, "
                  f"softfloat {expected_result:08x} flags {expected_flags:02x}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--lib", required=True, help="shared library built from ams_model_fpu.c")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--per-mode", type=int, default=24000,
                        help="random cases for each rounding instruction and mode")
    parser.add_argument("--per-op", type=int, default=30000,
                        help="random cases for each instruction without rounding")
    parser.add_argument("--show", type=int, default=20, help="mismatches printed")
    args = parser.parse_args()

    check_setup()
    print(f"softfloat_check: softfloatpy {sf.__version__}, seed {args.seed}")
    checker = Checker(args.lib, args.show)

    # arguments the entry point refuses
    for op, rm in ((len(OPS), 0), (-1, 0), (OP["fadd"], 5), (OP["fsqrt"], 7), (OP["fcvt.s.w"], -1)):
        result = checker.model(op, rm, 0x3F800000, 0x3F800000, 0, checker.flags_pointer)
        if result != 0 or checker.flags.value != 0xFFFFFFFF:
            print(f"MISMATCH op {op} rm {rm} is not refused")
            checker.mismatches += 1

    # special-value and halfway cases, every mode
    for name, a, b, c in directed_cases():
        for rm in range(5) if name in ROUNDING_OPS else [0]:
            checker.check(name, rm, a, b, c)
    directed = checker.cases

    # random operands, one generator per instruction and mode
    for number, name in enumerate(OPS):
        if name in ROUNDING_OPS:
            runs = [(rm, args.per_mode) for rm in range(5)]
        else:
            runs = [(None, args.per_op)]
        for rm, count in runs:
            rng = random.Random(args.seed * 1000 + number * 8 + (rm or 0))
            for _ in range(count):
                case_rm = rm if rm is not None else rng.randrange(8)
                a, b, c = random_operands(rng, name, case_rm if rm is not None else 0)
                checker.check(name, case_rm, a, b, c)
    random_cases = checker.cases - directed

    for name in OPS:
        print(f"{name:10} {checker.per_op[name]:8} cases")
    print(f"softfloat_check: {directed} directed and {random_cases} random cases, "
          f"{checker.mismatches} mismatches")
    return 1 if checker.mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
