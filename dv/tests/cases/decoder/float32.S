# Every Zfinx instruction with a spread of registers and rounding modes

        .option norelax
        .option norvc

        .irp rd, x0, x1, x10, x31
        .irp rs1, x0, x5, x17, x31
        .irp rs2, x0, x2, x12, x31
        .irp rm, rne, rtz, rdn, rup, rmm, dyn
        fadd.s \rd, \rs1, \rs2, \rm
        fsub.s \rd, \rs1, \rs2, \rm
        fmul.s \rd, \rs1, \rs2, \rm
        fdiv.s \rd, \rs1, \rs2, \rm
        .endr
        fsgnj.s \rd, \rs1, \rs2
        fsgnjn.s \rd, \rs1, \rs2
        fsgnjx.s \rd, \rs1, \rs2
        fmin.s \rd, \rs1, \rs2
        fmax.s \rd, \rs1, \rs2
        fle.s \rd, \rs1, \rs2
        flt.s \rd, \rs1, \rs2
        feq.s \rd, \rs1, \rs2
        .endr
        .irp rm, rne, rtz, rdn, rup, rmm, dyn
        fsqrt.s \rd, \rs1, \rm
        fcvt.w.s \rd, \rs1, \rm
        fcvt.wu.s \rd, \rs1, \rm
        fcvt.s.w \rd, \rs1, \rm
        fcvt.s.wu \rd, \rs1, \rm
        .endr
        fclass.s \rd, \rs1
        .endr
        .endr

        .irp rd, x0, x3, x31
        .irp rs1, x0, x6, x31
        .irp rs3, x0, x1, x20, x31
        .irp rm, rne, rtz, rdn, rup, rmm, dyn
        fmadd.s \rd, \rs1, x9, \rs3, \rm
        fmsub.s \rd, \rs1, x31, \rs3, \rm
        fnmsub.s \rd, \rs1, x0, \rs3, \rm
        fnmadd.s \rd, \rs1, x14, \rs3, \rm
        .endr
        .endr
        .endr
        .endr
