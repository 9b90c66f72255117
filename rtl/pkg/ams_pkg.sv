// Shared definitions of the Amidships-MCU core complex
package ams_pkg;

  import ams_fpu_pkg::fpu_op_e;
  import ams_fpu_pkg::fpu_rm_e;

  // Data path
  localparam int unsigned XLEN = 32;
  localparam int unsigned NUM_REGS = 32;
  localparam int unsigned REG_AW = 5;

  // Default sizes (the proofs shrink these)
  localparam int unsigned BTIC_ENTRIES_DEFAULT = 16;
  localparam int unsigned FETCH_QUEUE_DEPTH_DEFAULT = 4;
  localparam int unsigned NUM_IRQ_DEFAULT = 64;

  // Address map
  localparam logic [31:0] ITCM_BASE = 32'h8000_0000;
  localparam logic [31:0] ITCM_BYTES = 32'h0001_0000;
  localparam logic [31:0] DTCM_BASE = 32'h8010_0000;
  localparam logic [31:0] DTCM_BYTES = 32'h0000_8000;
  localparam logic [31:0] PERIPH_BASE = 32'h4000_0000;
  localparam logic [31:0] PERIPH_LAST = 32'h7FFF_FFFF;

  // TCM words: 64 data bits and 8 check bits
  localparam int unsigned TCM_DATA_W = 64;
  localparam int unsigned TCM_CHECK_W = 8;
  localparam int unsigned TCM_WORD_W = TCM_DATA_W + TCM_CHECK_W;
  localparam int unsigned TCM_WORD_BYTES = 8;
  localparam int unsigned TCM_BYTE_OFFSET_W = 3;

  localparam int unsigned ITCM_WORDS = 8192;
  localparam int unsigned ITCM_WORD_AW = 13;
  localparam int unsigned ITCM_BANK_WORDS = 4096;
  localparam int unsigned ITCM_BANK_AW = 12;
  localparam int unsigned DTCM_WORDS = 4096;
  localparam int unsigned DTCM_WORD_AW = 12;

  // Word address wide enough for either TCM
  localparam int unsigned TCM_WORD_AW = ITCM_WORD_AW;

  // The initializer writes one word of every bank a cycle
  localparam int unsigned TCM_INIT_CYCLES = 4096;

  // SRAM macro used by the RAM wrapper
  localparam int unsigned MACRO_WORDS = 2048;
  localparam int unsigned MACRO_AW = 11;
  localparam int unsigned MACRO_BITS = 39;

  // Fetch packet: one 64-bit TCM word, four halfword slots
  localparam int unsigned PACKET_BYTES = 8;
  localparam int unsigned PACKET_SLOTS = 4;
  localparam int unsigned ISSUE_WIDTH = 2;

  // TCM requester interfaces

  // One-word request (core data side, initializer, scrubber, slave port).
  // For ITCM, addr[0] is the bank (byte address bit 3).
  typedef struct packed {
    logic                   req;
    logic                   we;
    logic [TCM_WORD_AW-1:0] addr;
    logic [TCM_WORD_W-1:0]  wdata;
  } tcm_req_t;

  // ITCM fetch request from IF1: one or both packet banks, read only
  typedef struct packed {
    logic                    req;
    logic                    even_en;
    logic                    odd_en;
    logic [ITCM_BANK_AW-1:0] even_addr;
    logic [ITCM_BANK_AW-1:0] odd_addr;
  } itcm_fetch_req_t;

  // Corrected or uncorrectable error seen by a requester, sent to the TCM's
  // capture registers, event counter and scrubber
  typedef struct packed {
    logic                   valid;
    logic                   uncorrectable;
    logic [TCM_WORD_AW-1:0] addr;
    logic [TCM_CHECK_W-1:0] syndrome;
    logic [TCM_DATA_W-1:0]  data;
  } tcm_ecc_report_t;

  // Error capture registers of one TCM, read through CSRs
  typedef struct packed {
    logic                   valid;
    logic                   uncorrectable;
    logic                   overflow;
    logic [TCM_WORD_AW-1:0] addr;
    logic [TCM_CHECK_W-1:0] syndrome;
  } tcm_ecc_capture_t;

  // Front end to back end

  // One aligned instruction offered to ID, slot 0 the older
  typedef struct packed {
    logic        valid;
    logic [31:0] pc;
    logic [31:0] instr;        // compressed forms in [15:0], [31:16] zero
    logic        compressed;
    logic        pred_taken;   // static rule says taken: jal, c.j, c.jal, backward branch
    logic        btic_hit;     // the predicted-taken redirect hit the BTIC
    logic        fault;        // instruction access fault
    logic        fault_upper;  // the fault lies in the second halfword (mtval = pc + 2)
    logic        fault_ecc;    // the fault is an uncorrectable ITCM error
  } fetch_instr_t;

  // Redirect into IF1, always driven from a flop
  typedef struct packed {
    logic        valid;
    logic [31:0] target;
  } fetch_redirect_t;

  // Decoded instruction

  typedef enum logic [3:0] {
    CLASS_ALU      = 4'd0,
    CLASS_BRANCH   = 4'd1,
    CLASS_JAL      = 4'd2,
    CLASS_JALR     = 4'd3,
    CLASS_LOAD     = 4'd4,
    CLASS_STORE    = 4'd5,
    CLASS_MUL      = 4'd6,
    CLASS_DIV      = 4'd7,
    CLASS_CSR      = 4'd8,
    CLASS_SYSTEM   = 4'd9,   // ecall, ebreak, mret, wfi
    CLASS_FENCE    = 4'd10,
    CLASS_FENCE_I  = 4'd11,
    CLASS_ILLEGAL  = 4'd12,
    CLASS_FPU      = 4'd13,  // pipelined float op
    CLASS_FPU_ITER = 4'd14   // fdiv.s, fsqrt.s
  } instr_class_e;

  typedef enum logic [3:0] {
    ALU_ADD   = 4'd0,
    ALU_SUB   = 4'd1,
    ALU_SLL   = 4'd2,
    ALU_SLT   = 4'd3,
    ALU_SLTU  = 4'd4,
    ALU_XOR   = 4'd5,
    ALU_SRL   = 4'd6,
    ALU_SRA   = 4'd7,
    ALU_OR    = 4'd8,
    ALU_AND   = 4'd9,
    ALU_PASSB = 4'd10  // lui
  } alu_op_e;

  typedef enum logic [1:0] {
    SRC_A_RS1  = 2'd0,
    SRC_A_PC   = 2'd1,  // auipc
    SRC_A_ZERO = 2'd2
  } src_a_e;

  typedef enum logic [2:0] {
    BR_EQ  = 3'd0,
    BR_NE  = 3'd1,
    BR_LT  = 3'd4,
    BR_GE  = 3'd5,
    BR_LTU = 3'd6,
    BR_GEU = 3'd7
  } branch_op_e;

  typedef enum logic [2:0] {
    MD_MUL    = 3'd0,
    MD_MULH   = 3'd1,
    MD_MULHSU = 3'd2,
    MD_MULHU  = 3'd3,
    MD_DIV    = 3'd4,
    MD_DIVU   = 3'd5,
    MD_REM    = 3'd6,
    MD_REMU   = 3'd7
  } muldiv_op_e;

  typedef enum logic [1:0] {
    SIZE_BYTE = 2'd0,
    SIZE_HALF = 2'd1,
    SIZE_WORD = 2'd2
  } mem_size_e;

  typedef enum logic [1:0] {
    CSR_OP_RW = 2'd1,
    CSR_OP_RS = 2'd2,
    CSR_OP_RC = 2'd3
  } csr_op_e;

  typedef enum logic [1:0] {
    SYS_ECALL  = 2'd0,
    SYS_EBREAK = 2'd1,
    SYS_MRET   = 2'd2,
    SYS_WFI    = 2'd3
  } sys_op_e;

  typedef struct packed {
    instr_class_e      cls;
    logic [REG_AW-1:0] rs1;
    logic [REG_AW-1:0] rs2;
    logic [REG_AW-1:0] rd;
    logic              rs1_en;
    logic              rs2_en;
    logic              rd_en;         // writes a register other than x0
    logic [31:0]       imm;
    alu_op_e           alu_op;
    src_a_e            src_a;
    logic              src_b_imm;
    branch_op_e        br_op;
    muldiv_op_e        md_op;
    mem_size_e         mem_size;
    logic              mem_unsigned;
    csr_op_e           csr_op;
    logic              csr_imm;       // operand is the 5-bit uimm in rs1
    logic              csr_write;     // csrrw, or set/clear with a non-zero operand field
    logic [11:0]       csr_addr;
    sys_op_e           sys_op;
    fpu_op_e           fpu_op;
    fpu_rm_e           fpu_rm;        // rm field as encoded, RM_DYN included
    logic [REG_AW-1:0] rs3;
    logic              rs3_en;
    logic              compressed;
  } decoded_t;

  // Privilege, traps and CSRs

  typedef enum logic [1:0] {
    PRIV_U = 2'b00,
    PRIV_M = 2'b11
  } priv_e;

  // Exception causes (mcause, interrupt bit clear)
  localparam logic [4:0] EXC_INSTR_MISALIGNED = 5'd0;
  localparam logic [4:0] EXC_INSTR_ACCESS = 5'd1;
  localparam logic [4:0] EXC_ILLEGAL = 5'd2;
  localparam logic [4:0] EXC_BREAKPOINT = 5'd3;
  localparam logic [4:0] EXC_LOAD_MISALIGNED = 5'd4;
  localparam logic [4:0] EXC_LOAD_ACCESS = 5'd5;
  localparam logic [4:0] EXC_STORE_MISALIGNED = 5'd6;
  localparam logic [4:0] EXC_STORE_ACCESS = 5'd7;
  localparam logic [4:0] EXC_ECALL_U = 5'd8;
  localparam logic [4:0] EXC_ECALL_M = 5'd11;

  // Floating-point CSRs
  localparam logic [11:0] CSR_FFLAGS = 12'h001;
  localparam logic [11:0] CSR_FRM = 12'h002;
  localparam logic [11:0] CSR_FCSR = 12'h003;

  // Standard machine CSRs
  localparam logic [11:0] CSR_MSTATUS = 12'h300;
  localparam logic [11:0] CSR_MISA = 12'h301;
  localparam logic [11:0] CSR_MIE = 12'h304;
  localparam logic [11:0] CSR_MTVEC = 12'h305;
  localparam logic [11:0] CSR_MCOUNTEREN = 12'h306;
  localparam logic [11:0] CSR_MSTATUSH = 12'h310;
  localparam logic [11:0] CSR_MCOUNTINHIBIT = 12'h320;
  localparam logic [11:0] CSR_MHPMEVENT3 = 12'h323;
  localparam logic [11:0] CSR_MHPMEVENT6 = 12'h326;
  localparam logic [11:0] CSR_MSCRATCH = 12'h340;
  localparam logic [11:0] CSR_MEPC = 12'h341;
  localparam logic [11:0] CSR_MCAUSE = 12'h342;
  localparam logic [11:0] CSR_MTVAL = 12'h343;
  localparam logic [11:0] CSR_MIP = 12'h344;
  localparam logic [11:0] CSR_PMPCFG0 = 12'h3A0;
  localparam logic [11:0] CSR_PMPCFG3 = 12'h3A3;
  localparam logic [11:0] CSR_PMPADDR0 = 12'h3B0;
  localparam logic [11:0] CSR_PMPADDR15 = 12'h3BF;
  localparam logic [11:0] CSR_TSELECT = 12'h7A0;
  localparam logic [11:0] CSR_DCSR = 12'h7B0;
  localparam logic [11:0] CSR_DPC = 12'h7B1;
  localparam logic [11:0] CSR_DSCRATCH0 = 12'h7B2;
  localparam logic [11:0] CSR_MCYCLE = 12'hB00;
  localparam logic [11:0] CSR_MINSTRET = 12'hB02;
  localparam logic [11:0] CSR_MHPMCOUNTER3 = 12'hB03;
  localparam logic [11:0] CSR_MHPMCOUNTER6 = 12'hB06;
  localparam logic [11:0] CSR_MCYCLEH = 12'hB80;
  localparam logic [11:0] CSR_MINSTRETH = 12'hB82;
  localparam logic [11:0] CSR_MHPMCOUNTER3H = 12'hB83;
  localparam logic [11:0] CSR_MHPMCOUNTER6H = 12'hB86;
  localparam logic [11:0] CSR_CYCLE = 12'hC00;
  localparam logic [11:0] CSR_INSTRET = 12'hC02;
  localparam logic [11:0] CSR_HPMCOUNTER3 = 12'hC03;
  localparam logic [11:0] CSR_HPMCOUNTER6 = 12'hC06;
  localparam logic [11:0] CSR_CYCLEH = 12'hC80;
  localparam logic [11:0] CSR_INSTRETH = 12'hC82;
  localparam logic [11:0] CSR_HPMCOUNTER3H = 12'hC83;
  localparam logic [11:0] CSR_HPMCOUNTER6H = 12'hC86;
  localparam logic [11:0] CSR_MVENDORID = 12'hF11;
  localparam logic [11:0] CSR_MARCHID = 12'hF12;
  localparam logic [11:0] CSR_MIMPID = 12'hF13;
  localparam logic [11:0] CSR_MHARTID = 12'hF14;
  localparam logic [11:0] CSR_MCONFIGPTR = 12'hF15;

  // Custom machine CSRs, read/write
  localparam logic [11:0] CSR_MBTICSEL = 12'h7C0;  // BTIC entry select
  localparam logic [11:0] CSR_MBTICTAG = 12'h7C1;  // target and lock of the selected entry
  localparam logic [11:0] CSR_MTCMARB = 12'h7C8;  // arbiter mode
  localparam logic [11:0] CSR_MSTACK = 12'h7C9;  // register stacking
  localparam logic [11:0] CSR_MITCMERR = 12'h7D0;  // ITCM error capture: flags and word address
  localparam logic [11:0] CSR_MITCMSYN = 12'h7D1;  // ITCM error capture: syndrome
  localparam logic [11:0] CSR_MDTCMERR = 12'h7D2;  // DTCM error capture: flags and word address
  localparam logic [11:0] CSR_MDTCMSYN = 12'h7D3;  // DTCM error capture: syndrome
  localparam logic [11:0] CSR_MBPADDR0 = 12'h7E0;  // breakpoint comparators 0 to 3
  localparam logic [11:0] CSR_MBPADDR3 = 12'h7E3;
  localparam logic [11:0] CSR_MBPCTRL = 12'h7E4;  // breakpoint enables and actions
  localparam logic [11:0] CSR_MIRQEN0 = 12'hBC0;  // interrupt controller
  localparam logic [11:0] CSR_MIRQEN1 = 12'hBC1;
  localparam logic [11:0] CSR_MIRQPEND0 = 12'hBC2;
  localparam logic [11:0] CSR_MIRQPEND1 = 12'hBC3;
  localparam logic [11:0] CSR_MIRQTRIG0 = 12'hBC4;
  localparam logic [11:0] CSR_MIRQTRIG1 = 12'hBC5;
  localparam logic [11:0] CSR_MIRQTHRESH = 12'hBC6;
  localparam logic [11:0] CSR_MIRQLEVEL = 12'hBC7;
  localparam logic [11:0] CSR_MIRQVEC = 12'hBC8;
  localparam logic [11:0] CSR_MIRQID = 12'hBC9;
  localparam logic [11:0] CSR_MIRQPRIO0 = 12'hBD0;  // eight CSRs, eight 4-bit priorities each
  localparam logic [11:0] CSR_MIRQPRIO7 = 12'hBD7;

  // Custom machine CSRs, read only
  localparam logic [11:0] CSR_MSLOTCNT = 12'hFC0;  // slot counter

  // Fixed identification values
  localparam logic [31:0] MISA_VALUE = 32'h4010_1104;  // RV32 I M C U
  localparam logic [31:0] MVENDORID_VALUE = 32'h0;
  localparam logic [31:0] MARCHID_VALUE = 32'h0;
  localparam logic [31:0] MIMPID_VALUE = 32'h0000_0001;

  // mstatus fields
  localparam int unsigned MSTATUS_MIE_BIT = 3;
  localparam int unsigned MSTATUS_MPIE_BIT = 7;
  localparam int unsigned MSTATUS_MPP_LSB = 11;
  localparam int unsigned MSTATUS_MPRV_BIT = 17;

  // mstack fields
  localparam int unsigned MSTACK_EN_BIT = 0;
  localparam int unsigned MSTACK_FRAME_BIT = 1;
  localparam int unsigned MSTACK_PFRAME_BIT = 2;

  // Register stacking frame: ten doublewords below the new x2, each one
  // whole TCM word. DW0 holds mepc and the status word, DW1 to DW8 the
  // caller-saved registers (low word, high word) and DW9 fcsr.
  localparam int unsigned FRAME_WORDS = 10;
  localparam int unsigned FRAME_BYTES = FRAME_WORDS * TCM_WORD_BYTES;
  localparam int unsigned FRAME_INDEX_W = 4;
  localparam int unsigned FRAME_ALIGN_W = 4;
  localparam int unsigned FRAME_DW_STATUS = 0;
  localparam int unsigned FRAME_DW_FIRST_REG = 1;
  localparam int unsigned FRAME_DW_LAST_REG = 8;
  localparam int unsigned FRAME_DW_FCSR = 9;
  localparam logic [REG_AW-1:0] REG_SP = 5'd2;

  // Registers of each doubleword, by index, with x0 where none is saved
  localparam int unsigned FRAME_INDEXES = 2 ** FRAME_INDEX_W;
  localparam logic [FRAME_INDEXES-1:0][REG_AW-1:0] FRAME_REG_LOW = {
    {(FRAME_INDEXES - FRAME_WORDS) {5'd0}},
    5'd0,
    5'd30,
    5'd28,
    5'd16,
    5'd14,
    5'd12,
    5'd10,
    5'd6,
    5'd1,
    5'd0
  };
  localparam logic [FRAME_INDEXES-1:0][REG_AW-1:0] FRAME_REG_HIGH = {
    {(FRAME_INDEXES - FRAME_WORDS) {5'd0}},
    5'd0,
    5'd31,
    5'd29,
    5'd17,
    5'd15,
    5'd13,
    5'd11,
    5'd7,
    5'd5,
    5'd0
  };

  // Status word, the high word of DW0
  typedef struct packed {
    logic [1:0] reserved_31;
    priv_e      pmpp;         // mstatus.MPP before the entry
    logic       pmpie;        // mstatus.MPIE before the entry
    logic       reserved_26;
    logic       pframe;       // mstack.PFRAME before the entry
    logic       frame;        // mstack.FRAME before the entry
    logic [3:0] saved;        // saved level before the entry
    logic [3:0] level;        // saved level after the entry
    logic [2:0] reserved_15;
    priv_e      mpp;          // mstatus.MPP after the entry
    logic [2:0] reserved_10;
    logic       mpie;         // mstatus.MPIE after the entry
    logic [6:0] reserved_6;
  } frame_status_t;

  // State a stacked entry saves from before its take, after a CSR write of
  // the take cycle
  typedef struct packed {
    logic  frame;
    logic  pframe;
    logic  mpie;
    priv_e mpp;
  } stack_before_t;

  // Frame values a stacked mret hands the CSR file at its commit
  typedef struct packed {
    logic [31:0]   mepc;
    frame_status_t status;
    logic [7:0]    fcsr;
  } frame_restore_t;

  // Performance events, one per counter mhpmcounter3 to mhpmcounter6
  typedef struct packed {
    logic       btic_miss;      // committed predicted-taken transfer that missed
    logic [1:0] ex_redirect;    // committed mispredicts and jalr (0 to 1 a cycle)
    logic [1:0] ecc_corrected;  // corrected TCM errors this cycle (both TCMs)
    logic       slot_used;      // slave slot taken
  } perf_events_t;

  // Commit trace for the testbench, one lane per retiring instruction

  typedef struct packed {
    logic        valid;       // retired, or trapped (trap set)
    logic [31:0] pc;
    logic [31:0] instr;
    logic        rd_we;
    logic [4:0]  rd;
    logic [31:0] rd_wdata;
    logic        mem_we;
    logic [31:0] mem_addr;    // byte address of the store
    logic [3:0]  mem_strb;    // byte lanes within the aligned 32-bit word
    logic [31:0] mem_wdata;   // store data placed in its byte lanes
    logic        trap;        // this instruction trapped and did not retire
    logic [31:0] trap_cause;
    logic [31:0] trap_tval;
  } commit_lane_t;

  typedef struct packed {
    logic [31:0]  cycle;  // cycle number, 0 in the hart's first fetch cycle
    commit_lane_t lane1;  // younger
    commit_lane_t lane0;  // older
  } commit_trace_t;

  // Helpers

  function automatic logic in_itcm(logic [31:0] addr);
    return addr[31:16] == ITCM_BASE[31:16];
  endfunction

  function automatic logic in_dtcm(logic [31:0] addr);
    return addr[31:15] == DTCM_BASE[31:15];
  endfunction

  function automatic logic in_periph(logic [31:0] addr);
    return addr[31:30] == 2'b01;
  endfunction

endpackage
