# Every compressed form next to the 32-bit instruction it expands to
# The compressed form goes to section .rvc and the expansion to .base, in the
# same order, so the n-th halfword of one pairs with the n-th word of the other.

        .option norelax

        .macro PAIR compressed:req, base:req
        .pushsection .rvc, "ax"
        .option push
        .option rvc
        \compressed
        .option pop
        .popsection
        .pushsection .base, "ax"
        .option push
        .option norvc
        \base
        .option pop
        .popsection
        .endm

# Quadrant 0
        .irp rd, s0, s1, a0, a1, a2, a3, a4, a5
        .irp imm, 4, 8, 16, 32, 64, 128, 256, 512, 340, 516, 680, 1020
        PAIR "c.addi4spn \rd, sp, \imm", "addi \rd, sp, \imm"
        .endr
        .endr

        .irp rd, s0, s1, a0, a1, a2, a3, a4, a5
        .irp rs1, s0, s1, a0, a1, a2, a3, a4, a5
        .irp imm, 0, 4, 8, 16, 32, 40, 64, 84, 124
        PAIR "c.lw \rd, \imm(\rs1)", "lw \rd, \imm(\rs1)"
        PAIR "c.sw \rd, \imm(\rs1)", "sw \rd, \imm(\rs1)"
        .endr
        .endr
        .endr

# Quadrant 1
        PAIR "c.nop", "addi x0, x0, 0"
        .irp imm, -32, -17, -1, 1, 5, 15, 31
        PAIR "c.nop \imm", "addi x0, x0, \imm"
        .endr

        .irp rd, x0, x1, x2, x3, x4, x5, x6, x7, x8, x9, x10, x11, x12, x13, x14, x15, x16, x17, x18, x19, x20, x21, x22, x23, x24, x25, x26, x27, x28, x29, x30, x31
        .irp imm, -32, -21, -1, 1, 2, 4, 8, 10, 16, 31
        PAIR "c.addi \rd, \imm", "addi \rd, \rd, \imm"
        .endr
        .irp imm, -32, -1, 0, 1, 2, 4, 8, 16, 21, 31
        PAIR "c.li \rd, \imm", "addi \rd, x0, \imm"
        .endr
        .endr

        .irp rd, x0, x1, x3, x4, x5, x6, x7, x8, x9, x10, x11, x12, x13, x14, x15, x16, x17, x18, x19, x20, x21, x22, x23, x24, x25, x26, x27, x28, x29, x30, x31
        .irp imm, 1, 2, 4, 8, 16, 17, 31, 0xfffe0, 0xfffe1, 0xffff0, 0xfffff
        PAIR "c.lui \rd, \imm", "lui \rd, \imm"
        .endr
        .endr

        .irp rd, x1, x3, x10, x31
        PAIR "c.addi \rd, 0", "addi \rd, \rd, 0"
        .endr

        .irp imm, -512, -496, -256, -176, -16, 16, 32, 48, 64, 128, 256, 336, 400, 496
        PAIR "c.addi16sp sp, \imm", "addi sp, sp, \imm"
        .endr

        .irp offset, -2048, -1366, -1000, -2, 0, 2, 4, 8, 16, 32, 64, 128, 256, 512, 1024, 682, 1364, 2046
        PAIR "c.jal .+\offset", "jal x1, .+\offset"
        PAIR "c.j .+\offset", "jal x0, .+\offset"
        .endr

        .irp rd, s0, s1, a0, a1, a2, a3, a4, a5
        .irp shamt, 1, 2, 4, 8, 16, 21, 31
        PAIR "c.srli \rd, \shamt", "srli \rd, \rd, \shamt"
        PAIR "c.srai \rd, \shamt", "srai \rd, \rd, \shamt"
        .endr
        .irp imm, -32, -11, -1, 0, 1, 2, 4, 8, 16, 22, 31
        PAIR "c.andi \rd, \imm", "andi \rd, \rd, \imm"
        .endr
        .irp rs2, s0, s1, a0, a1, a2, a3, a4, a5
        PAIR "c.sub \rd, \rs2", "sub \rd, \rd, \rs2"
        PAIR "c.xor \rd, \rs2", "xor \rd, \rd, \rs2"
        PAIR "c.or \rd, \rs2", "or \rd, \rd, \rs2"
        PAIR "c.and \rd, \rs2", "and \rd, \rd, \rs2"
        .endr
        .irp offset, -256, -172, -2, 0, 2, 4, 8, 16, 32, 64, 128, 170, 254
        PAIR "c.beqz \rd, .+\offset", "beq \rd, x0, .+\offset"
        PAIR "c.bnez \rd, .+\offset", "bne \rd, x0, .+\offset"
        .endr
        .endr

# Quadrant 2
        .irp rd, x0, x1, x2, x3, x4, x5, x6, x7, x8, x9, x10, x11, x12, x13, x14, x15, x16, x17, x18, x19, x20, x21, x22, x23, x24, x25, x26, x27, x28, x29, x30, x31
        .irp shamt, 1, 2, 4, 8, 16, 21, 31
        PAIR "c.slli \rd, \shamt", "slli \rd, \rd, \shamt"
        .endr
        PAIR ".insn ci 2, 0, \rd, 0", "slli \rd, \rd, 0"
        .irp rs2, x1, x2, x5, x10, x21, x31
        PAIR "c.mv \rd, \rs2", "add \rd, x0, \rs2"
        PAIR "c.add \rd, \rs2", "add \rd, \rd, \rs2"
        .endr
        .irp imm, 0, 4, 8, 16, 32, 64, 84, 128, 168, 252
        PAIR "c.swsp \rd, \imm(sp)", "sw \rd, \imm(sp)"
        .endr
        .endr

        .irp rd, x1, x2, x3, x4, x5, x6, x7, x8, x9, x10, x11, x12, x13, x14, x15, x16, x17, x18, x19, x20, x21, x22, x23, x24, x25, x26, x27, x28, x29, x30, x31
        .irp imm, 0, 4, 8, 16, 32, 64, 84, 128, 168, 252
        PAIR "c.lwsp \rd, \imm(sp)", "lw \rd, \imm(sp)"
        .endr
        PAIR "c.jr \rd", "jalr x0, 0(\rd)"
        PAIR "c.jalr \rd", "jalr x1, 0(\rd)"
        .endr

        PAIR "c.ebreak", "ebreak"

# Shift HINTs with a zero amount, which the assembler refuses as c.srli and
# c.srai, are written as halfwords
        .altmacro
        .macro SHIFT_ZERO_PAIR index, reg
        .pushsection .rvc, "ax"
        .half 0x8001 + (\index << 7)
        .half 0x8401 + (\index << 7)
        .popsection
        .pushsection .base, "ax"
        .option push
        .option norvc
        srli x\reg, x\reg, 0
        srai x\reg, x\reg, 0
        .option pop
        .popsection
        .endm

        .irp index, 0, 1, 2, 3, 4, 5, 6, 7
        SHIFT_ZERO_PAIR \index, %(\index + 8)
        .endr
