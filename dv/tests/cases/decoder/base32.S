# Every RV32IM, Zicsr and Zifencei instruction with a spread of operands

        .option norelax
        .option norvc

        .irp rd, x0, x1, x2, x5, x8, x15, x16, x31
        .irp imm, 0, 1, 0x800, 0x7ffff, 0x80000, 0xfffff, 0x12345
        lui \rd, \imm
        auipc \rd, \imm
        .endr
        .irp offset, -1048576, -4096, -2, 0, 2, 2048, 4094, 699050, 1048574
        jal \rd, .+\offset
        .endr
        .endr

        .irp rd, x0, x1, x2, x7, x9, x17, x31
        .irp rs1, x0, x1, x3, x10, x30, x31
        .irp imm, -2048, -1, 0, 1, 1365, 2047
        jalr \rd, \imm(\rs1)
        lb \rd, \imm(\rs1)
        lh \rd, \imm(\rs1)
        lw \rd, \imm(\rs1)
        lbu \rd, \imm(\rs1)
        lhu \rd, \imm(\rs1)
        addi \rd, \rs1, \imm
        slti \rd, \rs1, \imm
        sltiu \rd, \rs1, \imm
        xori \rd, \rs1, \imm
        ori \rd, \rs1, \imm
        andi \rd, \rs1, \imm
        .endr
        .irp shamt, 0, 1, 15, 16, 31
        slli \rd, \rs1, \shamt
        srli \rd, \rs1, \shamt
        srai \rd, \rs1, \shamt
        .endr
        .irp rs2, x0, x2, x11, x31
        add \rd, \rs1, \rs2
        sub \rd, \rs1, \rs2
        sll \rd, \rs1, \rs2
        slt \rd, \rs1, \rs2
        sltu \rd, \rs1, \rs2
        xor \rd, \rs1, \rs2
        srl \rd, \rs1, \rs2
        sra \rd, \rs1, \rs2
        or \rd, \rs1, \rs2
        and \rd, \rs1, \rs2
        mul \rd, \rs1, \rs2
        mulh \rd, \rs1, \rs2
        mulhsu \rd, \rs1, \rs2
        mulhu \rd, \rs1, \rs2
        div \rd, \rs1, \rs2
        divu \rd, \rs1, \rs2
        rem \rd, \rs1, \rs2
        remu \rd, \rs1, \rs2
        .endr
        .irp csr, 0x300, 0x305, 0x341, 0x7c0, 0xb00, 0xc00, 0xf14, 0xfff
        csrrw \rd, \csr, \rs1
        csrrs \rd, \csr, \rs1
        csrrc \rd, \csr, \rs1
        .endr
        .endr
        .irp uimm, 0, 1, 16, 31
        .irp csr, 0x300, 0x344, 0x7c8, 0xbc0, 0xc80, 0xf11
        csrrwi \rd, \csr, \uimm
        csrrsi \rd, \csr, \uimm
        csrrci \rd, \csr, \uimm
        .endr
        .endr
        .endr

        .irp rs1, x0, x1, x4, x12, x31
        .irp rs2, x0, x2, x13, x31
        .irp imm, -2048, -1, 0, 1, 1365, 2047
        sb \rs2, \imm(\rs1)
        sh \rs2, \imm(\rs1)
        sw \rs2, \imm(\rs1)
        .endr
        .irp offset, -4096, -2730, -2, 0, 2, 1366, 4094
        beq \rs1, \rs2, .+\offset
        bne \rs1, \rs2, .+\offset
        blt \rs1, \rs2, .+\offset
        bge \rs1, \rs2, .+\offset
        bltu \rs1, \rs2, .+\offset
        bgeu \rs1, \rs2, .+\offset
        .endr
        .endr
        .endr

        fence
        fence iorw, iorw
        fence r, w
        fence w, r
        fence.tso
        fence.i
        ecall
        ebreak
        mret
        wfi
