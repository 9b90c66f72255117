/* Amidships-MCU: address map, CSR numbers and fields as seen by software */
#ifndef AMS_REGS_H
#define AMS_REGS_H

/* Release of the block that this header describes */
#define AMS_VERSION_MAJOR      1u
#define AMS_VERSION_MINOR      4u
#define AMS_VERSION_PATCH      1u

/* Address map */
#define AMS_ITCM_BASE          0x80000000u
#define AMS_ITCM_SIZE          0x00010000u
#define AMS_DTCM_BASE          0x80100000u
#define AMS_DTCM_SIZE          0x00008000u
#define AMS_PERIPH_BASE        0x40000000u
#define AMS_PERIPH_LAST        0x7FFFFFFFu

/* TCM words: 64 data bits and 8 check bits */
#define AMS_TCM_WORD_BYTES     8u
#define AMS_ITCM_WORDS         8192u
#define AMS_DTCM_WORDS         4096u

/* Float CSRs (Zfinx), reachable from U-mode */
#define CSR_FFLAGS             0x001
#define CSR_FRM                0x002
#define CSR_FCSR               0x003

#define FFLAGS_NX              (1u << 0)
#define FFLAGS_UF              (1u << 1)
#define FFLAGS_OF              (1u << 2)
#define FFLAGS_DZ              (1u << 3)
#define FFLAGS_NV              (1u << 4)
#define FCSR_FRM_SHIFT         5u
#define FCSR_FRM_MASK          (7u << FCSR_FRM_SHIFT)

/* Rounding modes of frm and of an instruction's rm field */
#define FRM_RNE                0u
#define FRM_RTZ                1u
#define FRM_RDN                2u
#define FRM_RUP                3u
#define FRM_RMM                4u

/* Standard machine CSRs */
#define CSR_MSTATUS            0x300
#define CSR_MISA               0x301
#define CSR_MIE                0x304
#define CSR_MTVEC              0x305
#define CSR_MCOUNTEREN         0x306
#define CSR_MSTATUSH           0x310
#define CSR_MCOUNTINHIBIT      0x320
#define CSR_MHPMEVENT3         0x323
#define CSR_MHPMEVENT4         0x324
#define CSR_MHPMEVENT5         0x325
#define CSR_MHPMEVENT6         0x326
#define CSR_MSCRATCH           0x340
#define CSR_MEPC               0x341
#define CSR_MCAUSE             0x342
#define CSR_MTVAL              0x343
#define CSR_MIP                0x344
#define CSR_PMPCFG0            0x3A0
#define CSR_PMPCFG1            0x3A1
#define CSR_PMPCFG2            0x3A2
#define CSR_PMPCFG3            0x3A3
#define CSR_PMPADDR0           0x3B0
#define CSR_PMPADDR(n)         (0x3B0 + (n))
#define CSR_PMPADDR15          0x3BF
#define CSR_MCYCLE             0xB00
#define CSR_MINSTRET           0xB02
#define CSR_MHPMCOUNTER3       0xB03
#define CSR_MHPMCOUNTER4       0xB04
#define CSR_MHPMCOUNTER5       0xB05
#define CSR_MHPMCOUNTER6       0xB06
#define CSR_MCYCLEH            0xB80
#define CSR_MINSTRETH          0xB82
#define CSR_MHPMCOUNTER3H      0xB83
#define CSR_MHPMCOUNTER4H      0xB84
#define CSR_MHPMCOUNTER5H      0xB85
#define CSR_MHPMCOUNTER6H      0xB86
#define CSR_MVENDORID          0xF11
#define CSR_MARCHID            0xF12
#define CSR_MIMPID             0xF13
#define CSR_MHARTID            0xF14
#define CSR_MCONFIGPTR         0xF15

/* User counter shadows */
#define CSR_CYCLE              0xC00
#define CSR_INSTRET            0xC02
#define CSR_HPMCOUNTER3        0xC03
#define CSR_HPMCOUNTER4        0xC04
#define CSR_HPMCOUNTER5        0xC05
#define CSR_HPMCOUNTER6        0xC06
#define CSR_CYCLEH             0xC80
#define CSR_INSTRETH           0xC82
#define CSR_HPMCOUNTER3H       0xC83
#define CSR_HPMCOUNTER4H       0xC84
#define CSR_HPMCOUNTER5H       0xC85
#define CSR_HPMCOUNTER6H       0xC86

/* Custom machine CSRs */
#define CSR_MBTICSEL           0x7C0
#define CSR_MBTICTAG           0x7C1
#define CSR_MTCMARB            0x7C8
#define CSR_MSTACK             0x7C9
#define CSR_MITCMERR           0x7D0
#define CSR_MITCMSYN           0x7D1
#define CSR_MDTCMERR           0x7D2
#define CSR_MDTCMSYN           0x7D3
#define CSR_MSLOTCNT           0xFC0

/* Interrupt controller */
#define CSR_MIRQEN0            0xBC0
#define CSR_MIRQEN1            0xBC1
#define CSR_MIRQPEND0          0xBC2
#define CSR_MIRQPEND1          0xBC3
#define CSR_MIRQTRIG0          0xBC4
#define CSR_MIRQTRIG1          0xBC5
#define CSR_MIRQTHRESH         0xBC6
#define CSR_MIRQLEVEL          0xBC7
#define CSR_MIRQVEC            0xBC8
#define CSR_MIRQID             0xBC9
#define CSR_MIRQPRIO0          0xBD0
#define CSR_MIRQPRIO(n)        (0xBD0 + (n))
#define CSR_MIRQPRIO7          0xBD7

/* Debug; dcsr, dpc and dscratch0 exist only while the hart is halted, and
   tselect is not implemented */
#define CSR_TSELECT            0x7A0
#define CSR_DCSR               0x7B0
#define CSR_DPC                0x7B1
#define CSR_DSCRATCH0          0x7B2
#define CSR_MBPADDR0           0x7E0
#define CSR_MBPADDR1           0x7E1
#define CSR_MBPADDR2           0x7E2
#define CSR_MBPADDR3           0x7E3
#define CSR_MBPCTRL            0x7E4

/* mstatus */
#define MSTATUS_MIE_SHIFT      3
#define MSTATUS_MIE            (1u << MSTATUS_MIE_SHIFT)
#define MSTATUS_MPIE_SHIFT     7
#define MSTATUS_MPIE           (1u << MSTATUS_MPIE_SHIFT)
#define MSTATUS_MPP_SHIFT      11
#define MSTATUS_MPP_MASK       (3u << MSTATUS_MPP_SHIFT)
#define MSTATUS_MPP_U          (0u << MSTATUS_MPP_SHIFT)
#define MSTATUS_MPP_M          (3u << MSTATUS_MPP_SHIFT)
#define MSTATUS_MPRV_SHIFT     17
#define MSTATUS_MPRV           (1u << MSTATUS_MPRV_SHIFT)

/* misa, fixed */
#define MISA_VALUE             0x40101104u

/* mie and mip; mip.MEIP is read only and shows the controller's request */
#define MIE_MEIE_SHIFT         11
#define MIE_MEIE               (1u << MIE_MEIE_SHIFT)
#define MIP_MEIP_SHIFT         11
#define MIP_MEIP               (1u << MIP_MEIP_SHIFT)

/* mtvec, direct mode only */
#define MTVEC_BASE_MASK        0xFFFFFFFCu

/* mcounteren and mcountinhibit */
#define COUNTER_CY             (1u << 0)
#define COUNTER_IR             (1u << 2)
#define COUNTER_HPM(n)         (1u << (n))
#define COUNTER_MASK           0x0000007Du

/* mhpmevent3 to mhpmevent6, read only event numbers */
#define HPM_EVENT_BTIC_MISS    1u
#define HPM_EVENT_EX_REDIRECT  2u
#define HPM_EVENT_ECC_CORRECTED 3u
#define HPM_EVENT_SLOT_USED    4u

/* mcause */
#define MCAUSE_INTERRUPT       0x80000000u
#define MCAUSE_CODE_MASK       0x0000001Fu
#define CAUSE_M_EXTERNAL       11u
#define MCAUSE_M_EXTERNAL      (MCAUSE_INTERRUPT | CAUSE_M_EXTERNAL)
#define CAUSE_INSTR_MISALIGNED 0u
#define CAUSE_INSTR_ACCESS     1u
#define CAUSE_ILLEGAL_INSTR    2u
#define CAUSE_BREAKPOINT       3u
#define CAUSE_LOAD_MISALIGNED  4u
#define CAUSE_LOAD_ACCESS      5u
#define CAUSE_STORE_MISALIGNED 6u
#define CAUSE_STORE_ACCESS     7u
#define CAUSE_ECALL_U          8u
#define CAUSE_ECALL_M          11u

/* pmpcfg: four 8-bit entries per CSR */
#define PMPCFG_R               (1u << 0)
#define PMPCFG_W               (1u << 1)
#define PMPCFG_X               (1u << 2)
#define PMPCFG_A_SHIFT         3
#define PMPCFG_A_MASK          (3u << PMPCFG_A_SHIFT)
#define PMPCFG_A_OFF           (0u << PMPCFG_A_SHIFT)
#define PMPCFG_A_TOR           (1u << PMPCFG_A_SHIFT)
#define PMPCFG_A_NA4           (2u << PMPCFG_A_SHIFT)
#define PMPCFG_A_NAPOT         (3u << PMPCFG_A_SHIFT)
#define PMPCFG_L               (1u << 7)
#define PMPCFG_ENTRY_SHIFT(n)  (8u * ((n) & 3u))

/* pmpaddr holds address bits 33:2; bits 31:30 read 0 */
#define PMPADDR_MASK           0x3FFFFFFFu
#define PMPADDR_SHIFT          2

/* mtcmarb */
#define MTCMARB_SLOT_MODE      (1u << 0)

/* mstack */
#define MSTACK_EN              (1u << 0)
#define MSTACK_FRAME           (1u << 1)
#define MSTACK_PFRAME          (1u << 2)

/* Stacking frame: ten doublewords from the new x2, byte offsets */
#define STACK_FRAME_BYTES      80u
#define STACK_FRAME_ALIGN      16u
#define STACK_FRAME_DW(k)      (8u * (k))
#define STACK_FRAME_MEPC       0u
#define STACK_FRAME_STATUS     4u
#define STACK_FRAME_RA         8u
#define STACK_FRAME_T0         12u
#define STACK_FRAME_T1         16u
#define STACK_FRAME_T2         20u
#define STACK_FRAME_A0         24u
#define STACK_FRAME_A1         28u
#define STACK_FRAME_A2         32u
#define STACK_FRAME_A3         36u
#define STACK_FRAME_A4         40u
#define STACK_FRAME_A5         44u
#define STACK_FRAME_A6         48u
#define STACK_FRAME_A7         52u
#define STACK_FRAME_T3         56u
#define STACK_FRAME_T4         60u
#define STACK_FRAME_T5         64u
#define STACK_FRAME_T6         68u
#define STACK_FRAME_FCSR       72u
#define STACK_FRAME_ZERO       76u

/* Status word of the frame; fields not named here are written 0 */
#define STACK_STATUS_MPIE      (1u << 7)
#define STACK_STATUS_MPP_SHIFT 11
#define STACK_STATUS_MPP_MASK  (3u << STACK_STATUS_MPP_SHIFT)
#define STACK_STATUS_LEVEL_SHIFT 16
#define STACK_STATUS_LEVEL_MASK (0xFu << STACK_STATUS_LEVEL_SHIFT)
#define STACK_STATUS_SAVED_SHIFT 20
#define STACK_STATUS_SAVED_MASK (0xFu << STACK_STATUS_SAVED_SHIFT)
#define STACK_STATUS_FRAME     (1u << 24)
#define STACK_STATUS_PFRAME    (1u << 25)
#define STACK_STATUS_PMPIE     (1u << 27)
#define STACK_STATUS_PMPP_SHIFT 28
#define STACK_STATUS_PMPP_MASK (3u << STACK_STATUS_PMPP_SHIFT)
#define STACK_FCSR_MASK        0x000000FFu

/* mitcmerr and mdtcmerr */
#define TCMERR_VALID           (1u << 31)
#define TCMERR_UNCORRECTABLE   (1u << 30)
#define TCMERR_OVERFLOW        (1u << 29)
#define TCMERR_WORD_MASK       0x00001FFFu
#define TCMERR_WORD_SHIFT      0
#define TCMERR_WORD_TO_OFFSET  3 /* byte offset in the TCM = word << 3 */

/* mitcmsyn and mdtcmsyn */
#define TCMSYN_SYNDROME_MASK   0x000000FFu

/* mbticsel */
#define AMS_BTIC_ENTRIES       16u
#define MBTICSEL_INDEX_MASK    0x0000000Fu

/* mbtictag: a write sets tag and lock and clears valid */
#define MBTICTAG_LOCK          (1u << 0)
#define MBTICTAG_TAG_MASK      0xFFFFFFFEu
/* mbtictag read: tag bit 1 does not read back */
#define MBTICTAG_VALID         (1u << 1)
#define MBTICTAG_TAG_READ_MASK 0xFFFFFFFCu

/* Interrupt sources; source n is bit n % 32 of the CSR pair's register n / 32 */
#define AMS_NUM_IRQ            64u
#define MIRQ_REG(n)            ((n) >> 5)
#define MIRQ_BIT(n)            (1u << ((n) & 31u))

/* mirqtrig; in mirqpend a written 1 clears an edge source's bit */
#define MIRQTRIG_LEVEL         0u
#define MIRQTRIG_EDGE          1u

/* mirqthresh, mirqlevel, mirqvec and mirqid */
#define MIRQTHRESH_MASK        0x0000000Fu
#define MIRQLEVEL_CURRENT_MASK 0x0000000Fu
#define MIRQLEVEL_SAVED_SHIFT  4
#define MIRQLEVEL_SAVED_MASK   (0xFu << MIRQLEVEL_SAVED_SHIFT)
#define MIRQVEC_BASE_MASK      0xFFFFFFFCu
#define MIRQVEC_ENTRY(base, n) (((base) & MIRQVEC_BASE_MASK) + 4u * (n))
#define MIRQID_MASK            0x0000003Fu

/* mirqprio: eight 4-bit priorities per CSR, 0 never requests */
#define MIRQPRIO_CSR(n)        (CSR_MIRQPRIO0 + ((n) >> 3))
#define MIRQPRIO_SHIFT(n)      (4u * ((n) & 7u))
#define MIRQPRIO_MASK          0x0000000Fu
#define MIRQPRIO_MAX           15u

/* dcsr */
#define DCSR_XDEBUGVER_SHIFT   28
#define DCSR_XDEBUGVER_MASK    (0xFu << DCSR_XDEBUGVER_SHIFT)
#define DCSR_XDEBUGVER         4u
#define DCSR_EBREAKM           (1u << 15)
#define DCSR_EBREAKU           (1u << 12)
#define DCSR_CAUSE_SHIFT       6
#define DCSR_CAUSE_MASK        (7u << DCSR_CAUSE_SHIFT)
#define DCSR_CAUSE_EBREAK      1u
#define DCSR_CAUSE_TRIGGER     2u
#define DCSR_CAUSE_HALTREQ     3u
#define DCSR_CAUSE_STEP        4u
#define DCSR_STEP              (1u << 2)
#define DCSR_PRV_MASK          3u
#define DCSR_PRV_U             0u
#define DCSR_PRV_M             3u

/* dpc and mbpaddr0 to mbpaddr3 hold halfword addresses */
#define DPC_MASK               0xFFFFFFFEu
#define MBPADDR_MASK           0xFFFFFFFEu

/* mbpctrl: enable and action of comparator n */
#define AMS_BREAKPOINTS        4u
#define MBPCTRL_ENABLE(n)      (1u << (n))
#define MBPCTRL_DEBUG(n)       (1u << (4u + (n)))   /* 0 breakpoint exception */

/* Debug register access numbers */
#define DBG_REGNO_CSR(csr)     (csr)
#define DBG_REGNO_GPR(n)       (0x1000u + (n))

/* mslotcnt */
#define MSLOTCNT_COUNT_MASK    0x0000000Fu
#define MSLOTCNT_SLOT          15u

#endif /* AMS_REGS_H */
