/* Reference model of the Amidships-MCU hart: RV32IMC, Zicsr, Zifencei, Zfinx,
   M and U modes, both TCMs, and the issue timing that fixes every commit cycle.
   The model walks the committed path in program order and places each
   instruction in its issue cycle with the pairing, use latency, frozen-cycle
   and release rules, so that wrong-path instructions never exist here. */
#include "ams_model.h"
#include "ams_model_fpu.h"

#include <inttypes.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* Address map */
#define ITCM_BASE 0x80000000u
#define ITCM_BYTES 0x10000u
#define DTCM_BASE 0x80100000u
#define DTCM_BYTES 0x8000u
#define TCM_WORD_BYTES 8u
#define TOHOST_ADDR 0x80107FF8u
#define PERIPH_BASE 0x40000000u
#define PERIPH_BYTES 0x40000000u

/* Exception causes */
#define CAUSE_FETCH_ACCESS 1u
#define CAUSE_ILLEGAL 2u
#define CAUSE_BREAKPOINT 3u
#define CAUSE_LOAD_MISALIGNED 4u
#define CAUSE_LOAD_ACCESS 5u
#define CAUSE_STORE_MISALIGNED 6u
#define CAUSE_STORE_ACCESS 7u
#define CAUSE_ECALL_U 8u
#define CAUSE_ECALL_M 11u

#define PRIV_U 0u
#define PRIV_M 3u

#define MSTATUS_MIE (1u << 3)
#define MSTATUS_MPIE (1u << 7)
#define MSTATUS_MPP_SHIFT 11
#define MSTATUS_MPP (3u << MSTATUS_MPP_SHIFT)
#define MSTATUS_MPRV (1u << 17)

#define CSR_MBTICSEL 0x7C0u
#define CSR_MBTICTAG 0x7C1u
#define CSR_MTCMARB 0x7C8u
#define CSR_MSTACK 0x7C9u
#define CSR_MSLOTCNT 0xFC0u

/* Debug CSRs and breakpoint comparators */
#define CSR_DCSR 0x7B0u
#define CSR_DPC 0x7B1u
#define CSR_DSCRATCH0 0x7B2u
#define CSR_MBPADDR0 0x7E0u
#define CSR_MBPADDR3 0x7E3u
#define CSR_MBPCTRL 0x7E4u
#define BP_COMPARATORS 4
#define MBPCTRL_MASK 0xFFu
#define MBPCTRL_ACTION_SHIFT 4
#define DCSR_XDEBUGVER (4u << 28)
#define DCSR_EBREAKM (1u << 15)
#define DCSR_EBREAKU (1u << 12)
#define DCSR_CAUSE_SHIFT 6
#define DCSR_CAUSE (7u << DCSR_CAUSE_SHIFT)
#define DCSR_STEP (1u << 2)
#define DCSR_PRV 3u
#define DCSR_WRITABLE (DCSR_EBREAKM | DCSR_EBREAKU | DCSR_STEP)
#define DEBUG_CAUSE_EBREAK 1u
#define DEBUG_CAUSE_TRIGGER 2u
#define DEBUG_CAUSE_HALT 3u
#define DEBUG_CAUSE_STEP 4u
#define EBREAK_BITS 0x00100073u

#define MISA_VALUE 0x40101104u
#define MIMPID_VALUE 1u
#define COUNTER_MASK 0x7Du /* CY, IR, HPM3 to HPM6 */

/* Float CSRs */
#define CSR_FFLAGS 0x001u
#define CSR_FRM 0x002u
#define CSR_FCSR 0x003u
#define FFLAGS_MASK 0x1Fu
#define FRM_MASK 0x7u
#define FRM_SHIFT 5
#define RM_DYNAMIC 7
#define FRM_WRITE_SHADOW 3 /* a CSR write of frm sits in EX, MEM and WB */

/* Use latencies and fixed offsets of the timing page */
#define LAT_ALU 0
#define LAT_LOAD 1
#define LAT_MUL 2
#define LAT_CSR 2
#define LAT_DIV 18
#define LAT_FP 2
#define WB_OFFSET 3
#define DIV_WB_OFFSET 18
#define K_BTIC_HIT 0
#define K_BTIC_MISS 2
#define K_EX_REDIRECT 4
#define K_WB_REDIRECT 3
#define K_HART_START 3

/* Cycles we keep freeze marks for; far more than any look-ahead */
#define FREEZE_RING 1024

#define BTIC_ENTRIES 16

/* Interrupt controller */
#define NUM_IRQ 64
#define IRQ_EVENT_MAX 4096
#define IRQ_HISTORY 4
#define IRQ_PRIORITY_CSRS 8
#define CSR_MIP 0x344u
#define CSR_MIRQEN0 0xBC0u
#define CSR_MIRQEN1 0xBC1u
#define CSR_MIRQPEND0 0xBC2u
#define CSR_MIRQPEND1 0xBC3u
#define CSR_MIRQTRIG0 0xBC4u
#define CSR_MIRQTRIG1 0xBC5u
#define CSR_MIRQTHRESH 0xBC6u
#define CSR_MIRQLEVEL 0xBC7u
#define CSR_MIRQVEC 0xBC8u
#define CSR_MIRQID 0xBC9u
#define CSR_MIRQPRIO0 0xBD0u
#define CSR_MIRQPRIO7 0xBD7u
#define MIE_MEIE (1u << 11)
#define MCAUSE_EXTERNAL 0x8000000Bu
#define WFI_BITS 0x10500073u
#define MRET_BITS 0x30200073u
/* A take in cycle n puts the handler's first instruction into issue in n + 7 */
#define IRQ_HANDLER_ISSUE 7
#define SLOT_PERIOD 16
#define SLOT_CYCLE 15
#define SEGMENT_RING 256
/* Cycles from a take or chain in which slots are held off */
#define IRQ_SLOT_HOLD 8

/* A bad vector entry faults in w+3 of a take in w, and the port's flop
   pulses a cycle later */
#define IRQ_VECTOR_ECC_PULSE 4

/* Peripheral bus: a sparse word memory and the responses of the testbench's
   responder, which accepts an address at once and answers a fixed number of
   cycles later */
#define BUS_WORDS 8192
#define BUS_QUEUE 64
#define BUS_RESP_OKAY 0
#define BUS_RESP_SLVERR 2
#define BUS_RESP_DECERR 3
#define BUS_DEFAULT_LATENCY 2

/* Pulses of ecc_uncorrectable_o not yet taken by the testbench */
#define ECC_PULSE_QUEUE 64

/* Register stacking: mstack bits, the frame and the cycles of a stacked
   take in w and a stacked mret in m */
#define MSTACK_EN 1u
#define MSTACK_FRAME 2u
#define MSTACK_PFRAME 4u
#define MSTACK_MASK 7u
#define FRAME_WORDS 10
#define FRAME_BYTES 80u
#define FRAME_ALIGN 16u
#define FRAME_CHECK 10      /* w+10 is frozen while the tenth write is made */
#define FRAME_MEM_WAIT 7    /* no load or store issues in w+7 and w+8 */
#define FRAME_VECTOR_WRITES 3 /* DW0 to DW2 are written before a vector fault */
#define FRAME_COMMIT 11     /* a stacked mret commits in m+11 */
#define FRAME_QUEUE 4096

/* Slave-port writes into ITCM, one 8-byte beat each */
#define SLAVE_WRITE_MAX 1024
#define HELD_SLOT_RING 16

typedef enum {
  CLASS_ALU,
  CLASS_BRANCH,
  CLASS_JAL,
  CLASS_JALR,
  CLASS_LOAD,
  CLASS_STORE,
  CLASS_MUL,
  CLASS_DIV,
  CLASS_FP,     /* every pipelined float instruction */
  CLASS_FP_DIV, /* fdiv.s and fsqrt.s */
  CLASS_CSR,
  CLASS_SYSTEM,
  CLASS_FENCE,
  CLASS_FENCE_I,
  CLASS_ILLEGAL,
  CLASS_FETCH_FAULT,
  CLASS_TRIGGER
} insn_class_t;

typedef enum { SYS_ECALL, SYS_EBREAK, SYS_MRET, SYS_WFI } sys_op_t;

typedef struct {
  uint32_t bits;     /* as fetched, 16-bit forms zero-extended */
  uint32_t expanded; /* 32-bit equivalent */
  int length;
  insn_class_t cls;
  int rd, rs1, rs2, rs3;
  int reads_rs1, reads_rs2, reads_rs3, writes_rd;
  int fp_op;       /* fpu_op_e of a float instruction */
  int rm;          /* its rm field, -1 when it has none */
  uint32_t fetch_tval;
  int fetch_ecc;     /* the fetch fault is an uncorrectable packet */
  int trigger_debug; /* a matched comparator asks for debug mode */
} insn_t;

typedef enum { REDIRECT_NONE, REDIRECT_TAKEN, REDIRECT_EX, REDIRECT_WB } redirect_t;

typedef struct {
  int valid, lock;
  uint32_t tag; /* target address, bit 0 clear */
} btic_entry_t;

/* From hart cycle `hart` on, hart cycles map onto real cycles from `real`,
   skipping slot cycles when `slot` is set */
typedef struct {
  int64_t hart, real;
  int slot;
} segment_t;

/* One slot of a slave beat into ITCM: the write, or for a partial-strobe
   beat first its read. It is pending from `due` on and happens in the first
   slot at or after it; `slot` is that cycle once it is known, and `frozen`
   says that the segments already skip it. */
typedef struct {
  int64_t due;
  uint32_t addr;
  uint64_t data;
  int after_previous;
  int64_t slot;
  int frozen;
  int read;      /* the read slot of a partial-strobe beat, which flushes nothing */
  int cancelled; /* its word was uncorrectable, so the beat writes nothing */
  uint8_t strb;
  int beat;      /* call order of the beat */
} slave_write_t;

/* Change of a synchronized interrupt line, from cycle0 on */
typedef struct {
  int64_t cycle0;
  int source;
  int level;
} irq_event_t;

/* One access on the master port, as the model predicts it */
typedef struct {
  int write;
  uint32_t addr;
  int size; /* AxSIZE */
  int prot;
  int strb;
  uint32_t wdata; /* in the lanes of the aligned word */
  int resp;
  int64_t cycle;    /* the WB cycle in which it goes out */
  int64_t response; /* the cycle in which the response is taken */
} bus_access_t;

/* One frame doubleword written by a stacked take or read by a stacked mret */
typedef struct {
  int write;
  uint32_t addr;
  uint64_t data;
  int64_t cycle;
} frame_access_t;

/* Controller registers as they stand in one cycle */
typedef struct {
  uint64_t enable, trigger, edge_pending;
  uint8_t priority[NUM_IRQ];
  uint32_t threshold, level, saved, vector, id;
} irq_regs_t;

/* What the priority tree computed from one cycle's state */
typedef struct {
  int64_t cycle;
  int winner;  /* highest enabled pending source, -1 for none */
  int request; /* winner above the threshold and the current level */
  int chain;   /* winner above the threshold and the saved level */
  int wake;    /* an enabled source is pending */
  int event;   /* an entry, mret or controller write in this cycle */
} irq_history_t;

typedef struct {
  /* Memory and image */
  uint8_t itcm[ITCM_BYTES];
  uint8_t dtcm[DTCM_BYTES];
  uint8_t itcm_image[ITCM_BYTES];
  uint8_t dtcm_image[DTCM_BYTES];
  uint8_t itcm_loaded[ITCM_BYTES];
  uint8_t dtcm_loaded[DTCM_BYTES];
  uint8_t itcm_bad[ITCM_BYTES / TCM_WORD_BYTES];
  uint8_t dtcm_bad[DTCM_BYTES / TCM_WORD_BYTES];
  uint8_t dtcm_taint[DTCM_BYTES / 4];
  uint8_t itcm_taint[ITCM_BYTES / 4];

  /* Architectural state */
  uint32_t x[32];
  uint8_t x_taint[32];
  uint32_t pc;
  uint32_t priv;
  uint32_t hart_id;
  uint32_t mstatus, mie, mtvec, mcounteren, mcountinhibit;
  uint32_t mscratch, mepc, mcause, mtval, mtcmarb;
  uint8_t pmpcfg[16];
  uint32_t pmpaddr[16];
  uint32_t mbpaddr[BP_COMPARATORS];
  uint32_t mbpctrl;
  uint32_t fflags, frm;
  uint32_t mstack;

  /* Debug. dcsr keeps ebreakm, ebreaku, cause, step and prv; xdebugver is
     added on reads. Cycles are real cycles. */
  uint32_t dcsr, dpc, dscratch0;
  int halted;
  int64_t halt_request;    /* the debug module raises a halt request in this cycle, -1 none */
  int halt_from_reset;     /* a halt request was held through the hart's reset release */
  int64_t debug_hold_until; /* an interrupt entry holds a halt back up to this cycle */
  int stepping;            /* a single step runs */
  int step_left;           /* and its instruction has left WB */
  int64_t step_wb;         /* in this cycle */
  int64_t decided;         /* commits and halts are decided up to this cycle */

  /* Counters: mcycle is kept as a value valid at cycle mcycle_at */
  uint64_t mcycle;
  int64_t mcycle_at;
  uint64_t minstret;
  uint64_t hpm[4];

  /* Issue timing */
  int64_t prev_issue;
  int prev_valid;
  int slot_b;        /* the last instruction issued as slot B */
  int prev_pairable; /* the previous instruction was a slot A that lets B join */
  int prev_rd;       /* register the previous slot A writes, 0 if none */
  int prev_mem, prev_muldiv, prev_branch, prev_fp;
  int new_stream;
  int64_t stream_anchor;
  int stream_k;
  int64_t ready[32];
  int64_t last_store_issue;
  int64_t div_block_until;
  int64_t frm_write_issue; /* the last CSR instruction that wrote frm or fcsr */
  int64_t freeze_cycle[FREEZE_RING];

  /* BTIC in program order */
  btic_entry_t btic[BTIC_ENTRIES];
  int btic_pointer;
  uint32_t mbticsel;

  /* The last miss's fill, kept until its target has issued */
  int fill_pending;
  int fill_entry;
  btic_entry_t fill_old;
  int fill_old_pointer;

  /* Slot mode. The issue timing runs in hart cycles, which stand still in
     slot cycles; segments map them onto real cycles. */
  int slot_phase_known;
  uint32_t slot_count_at_cycle0;
  segment_t segment[SEGMENT_RING];
  int segments;
  int64_t wb_hart;
  int steps;

  /* First blocked cycle of a core reset, -1 for none */
  int64_t block;

  /* Interrupt controller, run cycle by cycle behind the commits */
  int irq_present;
  irq_event_t irq_event[IRQ_EVENT_MAX];
  int irq_events, irq_next_event;
  int64_t irq_cycle;
  irq_regs_t irq_now, irq_next;
  uint64_t irq_line, irq_line_before, irq_clear;
  irq_history_t irq_history[IRQ_HISTORY];
  int64_t irq_checked; /* takes are decided up to this cycle */
  int64_t irq_block;   /* an mret or a controller write commits in this cycle */
  int refetch_after_partner; /* the deferred refetch leaves after slot B */
  int64_t enable_cycle;
  int enable_at_start; /* interrupts enabled before the commits of enable_cycle */
  int64_t irq_forced; /* a take moved to the end of a peripheral access */
  int irq_forced_source;

  /* Peripheral bus. A stall begins at hart cycle stall_hart, the WB cycle
     of an access, which is real cycle stall_start, and the hart cycle
     continues in stall_start + latency + 1, the cycle after the response. */
  int bus_present;
  int bus_latency;
  uint32_t bus_mem_base, bus_mem_last;
  uint32_t bus_slverr_base, bus_slverr_last;
  uint32_t bus_decerr_base, bus_decerr_last;
  uint32_t bus_key[BUS_WORDS];
  uint32_t bus_data[BUS_WORDS];
  uint8_t bus_used[BUS_WORDS];
  int bus_fill;
  bus_access_t bus_queue[BUS_QUEUE];
  int bus_head, bus_count;
  int64_t ecc_pulse[ECC_PULSE_QUEUE];
  int ecc_pulse_head, ecc_pulse_count;
  int stall_valid;
  int64_t stall_hart, stall_start;

  /* Slave writes into ITCM, in the order the port performs them */
  slave_write_t slave_write[SLAVE_WRITE_MAX];
  int slave_writes, slave_next;
  int64_t held_slot[HELD_SLOT_RING];
  int held_slots;

  /* Register stacking. The frame of a take is decided at the take, since
     nothing of the handler commits before its checks are known. */
  int64_t frame_mem_wait;   /* hart cycle of w+7 of the last stacked take */
  int64_t hold_from;        /* a stacked mret's hold window, which a chain extends */
  frame_access_t frame_queue[FRAME_QUEUE];
  int frame_head, frame_count, frame_dropped;

  /* Run control */
  int inited;
  int finished;
  int last_rd_unknown, last_taint, last_diverge;
} model_t;

static model_t *m;
static model_t *m_backup;

typedef enum { RETURN_COMMIT, RETURN_CHAIN, RETURN_FAULT } return_kind_t;

/* The stacked mret in WB, from its first WB cycle to the cycle it ends in */
static struct {
  return_kind_t kind;
  int64_t first, end;
  uint32_t tval;
  int ecc;
  uint32_t word[FRAME_WORDS][2];
  uint8_t taint[FRAME_WORDS][2];
} frame_return;

/* TCM errors, scrubs and the event counters, in ams_model_ecc.inc. We
   look this many younger instructions ahead for reads that a redirect
   flushed after they had reached EX. */
#define WRONG_PATH_INSNS 6
static void ecc_reset(void);
static void ecc_fetch_reach(uint32_t pc);
static void ecc_data_access(uint32_t addr, int store_writes, int64_t issue);
static void ecc_wrong_path(uint32_t pc, int count);
static void ecc_slave_slot(const slave_write_t *write);
static uint64_t ecc_slot_counter(int64_t cycle);
static void ecc_counter_write(int index, int high, int64_t cycle);
static int ecc_counter_unknown(int index);
static uint32_t ecc_capture_read(uint32_t csr, int *unknown);
static void ecc_capture_clear(uint32_t csr);
static void ecc_frame_read(uint32_t addr, int64_t read, int64_t report);
static void ecc_frame_write(uint32_t addr, int64_t cycle);

/* Register stacking, in ams_model_stack.inc */
static uint32_t mstack_after_trap(uint32_t before);
static int stack_enter(int64_t n, uint32_t saved_before, uint32_t mstack_before,
                       uint32_t mstatus_before, uint32_t priv_before, int vector_fault,
                       uint32_t *tval);
static int64_t stack_return(int64_t first, int chain_enabled, int *source);
static void stack_return_levels(void);

static void model_error(const char *format, ...) {
  va_list args;
  va_start(args, format);
  fprintf(stderr, "ams_model: error: ");
  vfprintf(stderr, format, args);
  fprintf(stderr, "\n");
  va_end(args);
}

/* ------------------------------------------------------------------------ */
/* Memory                                                                   */
/* ------------------------------------------------------------------------ */

static int in_itcm(uint32_t addr) { return addr - ITCM_BASE < ITCM_BYTES; }
static int in_dtcm(uint32_t addr) { return addr - DTCM_BASE < DTCM_BYTES; }

static uint8_t *byte_ptr(uint32_t addr) {
  if (in_itcm(addr)) return &m->itcm[addr - ITCM_BASE];
  if (in_dtcm(addr)) return &m->dtcm[addr - DTCM_BASE];
  return NULL;
}

static int word_bad(uint32_t addr) {
  if (in_itcm(addr)) return m->itcm_bad[(addr - ITCM_BASE) / TCM_WORD_BYTES];
  if (in_dtcm(addr)) return m->dtcm_bad[(addr - DTCM_BASE) / TCM_WORD_BYTES];
  return 0;
}

static void ecc_pulse_record(int64_t cycle) {
  if (m->ecc_pulse_count == ECC_PULSE_QUEUE) {
    model_error("more than %d error pulses not taken by the testbench; the oldest is dropped",
                ECC_PULSE_QUEUE);
    m->ecc_pulse_head = (m->ecc_pulse_head + 1) % ECC_PULSE_QUEUE;
    m->ecc_pulse_count--;
  }
  m->ecc_pulse[(m->ecc_pulse_head + m->ecc_pulse_count) % ECC_PULSE_QUEUE] = cycle;
  m->ecc_pulse_count++;
}

static uint8_t *taint_ptr(uint32_t addr) {
  if (in_itcm(addr)) return &m->itcm_taint[(addr - ITCM_BASE) / 4];
  if (in_dtcm(addr)) return &m->dtcm_taint[(addr - DTCM_BASE) / 4];
  return NULL;
}

static uint32_t mem_read(uint32_t addr, int bytes) {
  uint32_t value = 0;
  for (int i = 0; i < bytes; i++) value |= (uint32_t)*byte_ptr(addr + i) << (8 * i);
  return value;
}

static void mem_write(uint32_t addr, int bytes, uint32_t value) {
  for (int i = 0; i < bytes; i++) *byte_ptr(addr + i) = (uint8_t)(value >> (8 * i));
}

/* Peripheral memory, one slot per aligned word, linear probing */
static int in_periph(uint32_t addr) { return addr - PERIPH_BASE < PERIPH_BYTES; }

static int bus_slot(uint32_t word_addr, int create) {
  uint32_t index = (word_addr >> 2) * 2654435761u % BUS_WORDS;
  for (int probe = 0; probe < BUS_WORDS; probe++) {
    uint32_t at = (index + probe) % BUS_WORDS;
    if (m->bus_used[at] && m->bus_key[at] == word_addr) return (int)at;
    if (!m->bus_used[at]) {
      if (!create) return -1;
      if (m->bus_fill >= BUS_WORDS - 1) {
        model_error("peripheral memory full (%d words)", BUS_WORDS);
        return -1;
      }
      m->bus_used[at] = 1;
      m->bus_key[at] = word_addr;
      m->bus_data[at] = 0;
      m->bus_fill++;
      return (int)at;
    }
  }
  return -1;
}

static uint32_t bus_word(uint32_t word_addr) {
  int at = bus_slot(word_addr, 0);
  return at < 0 ? 0 : m->bus_data[at];
}

static void bus_set_word(uint32_t word_addr, uint32_t value, uint32_t mask) {
  int at = bus_slot(word_addr, 1);
  if (at >= 0) m->bus_data[at] = (m->bus_data[at] & ~mask) | (value & mask);
}

static int in_range(uint32_t addr, uint32_t base, uint32_t last) {
  return base <= last && addr >= base && addr <= last;
}

static int bus_response(uint32_t addr) {
  if (in_range(addr, m->bus_slverr_base, m->bus_slverr_last)) return BUS_RESP_SLVERR;
  if (in_range(addr, m->bus_decerr_base, m->bus_decerr_last)) return BUS_RESP_DECERR;
  if (in_range(addr, m->bus_mem_base, m->bus_mem_last)) return BUS_RESP_OKAY;
  return BUS_RESP_DECERR;
}

static int load_image_byte(uint32_t addr, uint8_t value) {
  if (in_itcm(addr)) {
    m->itcm[addr - ITCM_BASE] = value;
    m->itcm_image[addr - ITCM_BASE] = value;
    m->itcm_loaded[addr - ITCM_BASE] = 1;
    return 0;
  }
  if (in_dtcm(addr)) {
    m->dtcm[addr - DTCM_BASE] = value;
    m->dtcm_image[addr - DTCM_BASE] = value;
    m->dtcm_loaded[addr - DTCM_BASE] = 1;
    return 0;
  }
  return -1;
}

static int load_hex(const char *path) {
  FILE *file = fopen(path, "r");
  if (!file) {
    model_error("cannot open %s", path);
    return -1;
  }
  char token[64];
  uint32_t addr = 0;
  int have_addr = 0;
  while (fscanf(file, "%63s", token) == 1) {
    char *end;
    if (token[0] == '@') {
      addr = (uint32_t)strtoul(token + 1, &end, 16);
      if (*end) goto bad;
      have_addr = 1;
      continue;
    }
    unsigned long value = strtoul(token, &end, 16);
    if (*end || value > 0xFF || !have_addr) goto bad;
    if (load_image_byte(addr, (uint8_t)value)) {
      model_error("%s: byte at 0x%08x lies outside both TCMs", path, addr);
      fclose(file);
      return -1;
    }
    addr++;
  }
  fclose(file);
  return 0;
bad:
  model_error("%s: cannot parse '%s'", path, token);
  fclose(file);
  return -1;
}

/* ------------------------------------------------------------------------ */
/* Decode                                                                   */
/* ------------------------------------------------------------------------ */

static uint32_t bits(uint32_t value, int hi, int lo) {
  return (value >> lo) & ((1u << (hi - lo + 1)) - 1u);
}

static int32_t sign_extend(uint32_t value, int width) {
  uint32_t sign = 1u << (width - 1);
  return (int32_t)((value ^ sign) - sign);
}

/* 32-bit encoders used by the RVC expansion */
static uint32_t enc_i(int32_t imm, int rs1, int f3, int rd, int opcode) {
  return ((uint32_t)imm & 0xFFFu) << 20 | rs1 << 15 | f3 << 12 | rd << 7 | opcode;
}
static uint32_t enc_r(int f7, int rs2, int rs1, int f3, int rd, int opcode) {
  return (uint32_t)f7 << 25 | rs2 << 20 | rs1 << 15 | f3 << 12 | rd << 7 | opcode;
}
static uint32_t enc_s(int32_t imm, int rs2, int rs1, int f3, int opcode) {
  uint32_t u = (uint32_t)imm;
  return bits(u, 11, 5) << 25 | rs2 << 20 | rs1 << 15 | f3 << 12 | bits(u, 4, 0) << 7 | opcode;
}
static uint32_t enc_b(int32_t imm, int rs2, int rs1, int f3) {
  uint32_t u = (uint32_t)imm;
  return bits(u, 12, 12) << 31 | bits(u, 10, 5) << 25 | rs2 << 20 | rs1 << 15 | f3 << 12 |
         bits(u, 4, 1) << 8 | bits(u, 11, 11) << 7 | 0x63;
}
static uint32_t enc_j(int32_t imm, int rd) {
  uint32_t u = (uint32_t)imm;
  return bits(u, 20, 20) << 31 | bits(u, 10, 1) << 21 | bits(u, 11, 11) << 20 |
         bits(u, 19, 12) << 12 | rd << 7 | 0x6F;
}

/* Expand a compressed instruction; 0 means illegal or reserved */
static uint32_t expand_rvc(uint32_t c) {
  int quadrant = c & 3;
  int f3 = bits(c, 15, 13);
  int rd = bits(c, 11, 7);
  int rs2 = bits(c, 6, 2);
  int rdp = 8 + bits(c, 4, 2);
  int rs1p = 8 + bits(c, 9, 7);
  if (quadrant == 0) {
    switch (f3) {
      case 0: { /* c.addi4spn */
        uint32_t imm = bits(c, 10, 7) << 6 | bits(c, 12, 11) << 4 | bits(c, 5, 5) << 3 |
                       bits(c, 6, 6) << 2;
        if (imm == 0) return 0;
        return enc_i(imm, 2, 0, rdp, 0x13);
      }
      case 2: { /* c.lw */
        uint32_t imm = bits(c, 5, 5) << 6 | bits(c, 12, 10) << 3 | bits(c, 6, 6) << 2;
        return enc_i(imm, rs1p, 2, rdp, 0x03);
      }
      case 6: { /* c.sw */
        uint32_t imm = bits(c, 5, 5) << 6 | bits(c, 12, 10) << 3 | bits(c, 6, 6) << 2;
        return enc_s(imm, rdp, rs1p, 2, 0x23);
      }
      default:
        return 0;
    }
  }
  if (quadrant == 1) {
    int32_t imm6 = sign_extend(bits(c, 12, 12) << 5 | bits(c, 6, 2), 6);
    switch (f3) {
      case 0: /* c.addi, c.nop and hints */
        return enc_i(imm6, rd, 0, rd, 0x13);
      case 1:
      case 5: { /* c.jal, c.j */
        uint32_t imm = bits(c, 12, 12) << 11 | bits(c, 8, 8) << 10 | bits(c, 10, 9) << 8 |
                       bits(c, 6, 6) << 7 | bits(c, 7, 7) << 6 | bits(c, 2, 2) << 5 |
                       bits(c, 11, 11) << 4 | bits(c, 5, 3) << 1;
        return enc_j(sign_extend(imm, 12), f3 == 1 ? 1 : 0);
      }
      case 2: /* c.li */
        return enc_i(imm6, 0, 0, rd, 0x13);
      case 3:
        if (rd == 2) { /* c.addi16sp */
          uint32_t imm = bits(c, 12, 12) << 9 | bits(c, 4, 3) << 7 | bits(c, 5, 5) << 6 |
                         bits(c, 2, 2) << 5 | bits(c, 6, 6) << 4;
          if (imm == 0) return 0;
          return enc_i(sign_extend(imm, 10), 2, 0, 2, 0x13);
        }
        if (imm6 == 0) return 0; /* c.lui with zero immediate is reserved */
        return ((uint32_t)imm6 << 12) | rd << 7 | 0x37;
      case 4: {
        int funct2 = bits(c, 11, 10);
        int shamt_hi = bits(c, 12, 12);
        int shamt = bits(c, 6, 2);
        if (funct2 == 0) return shamt_hi ? 0 : enc_i(shamt, rs1p, 5, rs1p, 0x13);
        if (funct2 == 1) return shamt_hi ? 0 : enc_i(0x400 | shamt, rs1p, 5, rs1p, 0x13);
        if (funct2 == 2) return enc_i(imm6, rs1p, 7, rs1p, 0x13);
        if (shamt_hi) return 0; /* RV64 word forms */
        switch (bits(c, 6, 5)) {
          case 0: return enc_r(0x20, rdp, rs1p, 0, rs1p, 0x33);
          case 1: return enc_r(0, rdp, rs1p, 4, rs1p, 0x33);
          case 2: return enc_r(0, rdp, rs1p, 6, rs1p, 0x33);
          default: return enc_r(0, rdp, rs1p, 7, rs1p, 0x33);
        }
      }
      default: { /* c.beqz, c.bnez */
        uint32_t imm = bits(c, 12, 12) << 8 | bits(c, 6, 5) << 6 | bits(c, 2, 2) << 5 |
                       bits(c, 11, 10) << 3 | bits(c, 4, 3) << 1;
        return enc_b(sign_extend(imm, 9), 0, rs1p, f3 == 6 ? 0 : 1);
      }
    }
  }
  /* quadrant 2 */
  switch (f3) {
    case 0: /* c.slli */
      if (bits(c, 12, 12)) return 0;
      return enc_i(bits(c, 6, 2), rd, 1, rd, 0x13);
    case 2: { /* c.lwsp */
      uint32_t imm = bits(c, 3, 2) << 6 | bits(c, 12, 12) << 5 | bits(c, 6, 4) << 2;
      if (rd == 0) return 0;
      return enc_i(imm, 2, 2, rd, 0x03);
    }
    case 4:
      if (!bits(c, 12, 12)) {
        if (rs2 == 0) return rd == 0 ? 0 : enc_i(0, rd, 0, 0, 0x67); /* c.jr */
        return enc_r(0, rs2, 0, 0, rd, 0x33);                        /* c.mv */
      }
      if (rs2 == 0) {
        if (rd == 0) return 0x00100073;       /* c.ebreak */
        return enc_i(0, rd, 0, 1, 0x67);      /* c.jalr */
      }
      return enc_r(0, rs2, rd, 0, rd, 0x33); /* c.add */
    case 6: { /* c.swsp */
      uint32_t imm = bits(c, 8, 7) << 6 | bits(c, 12, 9) << 2;
      return enc_s(imm, rs2, 2, 2, 0x23);
    }
    default:
      return 0;
  }
}

/* OP-FP and the four FMA opcodes, on the integer registers. A dynamic rm
   is checked against frm as every older instruction has left it, which is
   the model's current frm since it runs in program order. The rm field
   stays set on an instruction that only frm makes illegal, because it still
   waits for a CSR write of frm like any dynamic-rm instruction. */
static void decode_fp(insn_t *in) {
  uint32_t w = in->expanded;
  int opcode = w & 0x7F;
  int f3 = bits(w, 14, 12);
  int funct5 = bits(w, 31, 27);
  int rounds = 1;
  int reads_rs2 = 1;
  int op;

  if (bits(w, 26, 25) != 0) return;
  switch (opcode) {
    case 0x43: op = AMS_FPU_MADD; break;
    case 0x47: op = AMS_FPU_MSUB; break;
    case 0x4B: op = AMS_FPU_NMSUB; break;
    case 0x4F: op = AMS_FPU_NMADD; break;
    default:
      rounds = 0;
      switch (funct5) {
        case 0x00: op = AMS_FPU_ADD; rounds = 1; break;
        case 0x01: op = AMS_FPU_SUB; rounds = 1; break;
        case 0x02: op = AMS_FPU_MUL; rounds = 1; break;
        case 0x03: op = AMS_FPU_DIV; rounds = 1; break;
        case 0x0B:
          if (in->rs2 != 0) return;
          op = AMS_FPU_SQRT;
          rounds = 1;
          reads_rs2 = 0;
          break;
        case 0x04:
          if (f3 > 2) return;
          op = AMS_FPU_SGNJ + f3;
          break;
        case 0x05:
          if (f3 > 1) return;
          op = AMS_FPU_MIN + f3;
          break;
        case 0x14:
          if (f3 > 2) return;
          op = f3 == 0 ? AMS_FPU_LE : f3 == 1 ? AMS_FPU_LT : AMS_FPU_EQ;
          break;
        case 0x1C: /* funct3 000 is fmv.x.w, which Zfinx removes */
          if (f3 != 1 || in->rs2 != 0) return;
          op = AMS_FPU_CLASS;
          reads_rs2 = 0;
          break;
        case 0x18:
          if (in->rs2 > 1) return;
          op = AMS_FPU_CVT_W_S + in->rs2;
          rounds = 1;
          reads_rs2 = 0;
          break;
        case 0x1A:
          if (in->rs2 > 1) return;
          op = AMS_FPU_CVT_S_W + in->rs2;
          rounds = 1;
          reads_rs2 = 0;
          break;
        default:
          return;
      }
  }

  if (rounds) {
    if (f3 == 5 || f3 == 6) return;
    in->rm = f3;
    if (f3 == RM_DYNAMIC && m->frm > AMS_FPU_RMM) return;
  }
  in->cls = op == AMS_FPU_DIV || op == AMS_FPU_SQRT ? CLASS_FP_DIV : CLASS_FP;
  in->fp_op = op;
  in->reads_rs1 = in->writes_rd = 1;
  in->reads_rs2 = reads_rs2;
  if (opcode != 0x53) {
    in->rs3 = funct5;
    in->reads_rs3 = 1;
  }
}

/* Classify a 32-bit instruction; fills the class and register use */
static void decode32(insn_t *in) {
  uint32_t w = in->expanded;
  int opcode = w & 0x7F;
  int f3 = bits(w, 14, 12);
  int f7 = bits(w, 31, 25);
  in->rd = bits(w, 11, 7);
  in->rs1 = bits(w, 19, 15);
  in->rs2 = bits(w, 24, 20);
  in->reads_rs1 = in->reads_rs2 = in->reads_rs3 = in->writes_rd = 0;
  in->rm = -1;
  in->cls = CLASS_ILLEGAL;
  switch (opcode) {
    case 0x37:
    case 0x17:
      in->cls = CLASS_ALU;
      in->writes_rd = 1;
      break;
    case 0x6F:
      in->cls = CLASS_JAL;
      in->writes_rd = 1;
      break;
    case 0x67:
      if (f3 != 0) break;
      in->cls = CLASS_JALR;
      in->reads_rs1 = in->writes_rd = 1;
      break;
    case 0x63:
      if (f3 == 2 || f3 == 3) break;
      in->cls = CLASS_BRANCH;
      in->reads_rs1 = in->reads_rs2 = 1;
      break;
    case 0x03:
      if (f3 == 3 || f3 > 5) break;
      in->cls = CLASS_LOAD;
      in->reads_rs1 = in->writes_rd = 1;
      break;
    case 0x23:
      if (f3 > 2) break;
      in->cls = CLASS_STORE;
      in->reads_rs1 = in->reads_rs2 = 1;
      break;
    case 0x13:
      if (f3 == 1 && f7 != 0) break;
      if (f3 == 5 && f7 != 0 && f7 != 0x20) break;
      in->cls = CLASS_ALU;
      in->reads_rs1 = in->writes_rd = 1;
      break;
    case 0x33:
      if (f7 == 1) {
        in->cls = f3 >= 4 ? CLASS_DIV : CLASS_MUL;
      } else if (f7 == 0 || (f7 == 0x20 && (f3 == 0 || f3 == 5))) {
        in->cls = CLASS_ALU;
      } else {
        break;
      }
      in->reads_rs1 = in->reads_rs2 = in->writes_rd = 1;
      break;
    case 0x53:
    case 0x43:
    case 0x47:
    case 0x4B:
    case 0x4F:
      decode_fp(in);
      break;
    case 0x0F:
      if (f3 == 0) in->cls = CLASS_FENCE;
      if (f3 == 1) in->cls = CLASS_FENCE_I;
      break;
    case 0x73:
      if (f3 == 0) {
        if (w == 0x00000073 || w == 0x00100073 || w == 0x30200073 || w == 0x10500073)
          in->cls = CLASS_SYSTEM;
      } else if (f3 != 4) {
        in->cls = CLASS_CSR;
        in->writes_rd = 1;
        in->reads_rs1 = f3 < 4;
      }
      break;
    default:
      break;
  }
  if (in->cls == CLASS_ILLEGAL) in->reads_rs1 = in->reads_rs2 = in->reads_rs3 = in->writes_rd = 0;
  if (in->rd == 0) in->writes_rd = 0;
}

/* ------------------------------------------------------------------------ */
/* PMP                                                                      */
/* ------------------------------------------------------------------------ */

#define PMP_ENTRIES 16
#define PMP_R 1u
#define PMP_W 2u
#define PMP_X 4u
#define PMP_LOCK 0x80u

/* Whether entry i's region holds the word (byte address bits 33:2) */
static int pmp_match(int i, uint64_t word) {
  uint64_t top = m->pmpaddr[i];
  switch ((m->pmpcfg[i] >> 3) & 3) {
    case 1: { /* TOR */
      uint64_t base = i > 0 ? m->pmpaddr[i - 1] : 0;
      return base <= word && word < top;
    }
    case 2: /* NA4 */
      return word == top;
    case 3: { /* NAPOT: the trailing ones and the zero above them are ignored */
      int ones = 0;
      while (ones < 40 && ((top >> ones) & 1)) ones++;
      uint64_t mask = ~((2ull << ones) - 1);
      return (word & mask) == (top & mask);
    }
    default:
      return 0;
  }
}

/* The lowest matching entry decides. M-mode is held only by locked entries,
   U-mode needs a matching entry with the permission. */
static int pmp_allow(uint32_t addr, uint32_t priv, uint32_t permission) {
  uint64_t word = addr >> 2;
  for (int i = 0; i < PMP_ENTRIES; i++) {
    if (!pmp_match(i, word)) continue;
    if (priv == PRIV_M && !(m->pmpcfg[i] & PMP_LOCK)) return 1;
    return (m->pmpcfg[i] & permission) != 0;
  }
  return priv == PRIV_M;
}

/* Privilege of loads and stores: MPP under MPRV in M-mode */
static uint32_t data_priv(void) {
  if (m->priv == PRIV_M && (m->mstatus & MSTATUS_MPRV))
    return (m->mstatus & MSTATUS_MPP) >> MSTATUS_MPP_SHIFT;
  return m->priv;
}

/* Fetch result for a halfword: 0 good, 1 outside ITCM or at an odd
   address, 2 uncorrectable, 3 refused by the PMP. Fetch checks whole words
   with the current privilege; every change of either redirects fetch, so
   the check made here is the one the fetch of this instruction saw. Only a
   boot address can be odd, since every other source of a pc clears bit 0,
   and it faults as one outside ITCM does. */
static int fetch_half(uint32_t addr, uint32_t *half) {
  if (!in_itcm(addr) || (addr & 1u)) {
    *half = 0;
    return 1;
  }
  *half = mem_read(addr, 2);
  if (word_bad(addr)) return 2;
  return pmp_allow(addr & ~3u, m->priv, PMP_X) ? 0 : 3;
}

/* Lowest enabled comparator on the instruction's first halfword, -1 none */
static int breakpoint_match(uint32_t pc) {
  for (int i = 0; i < BP_COMPARATORS; i++)
    if (((m->mbpctrl >> i) & 1u) && m->mbpaddr[i] == (pc & ~1u)) return i;
  return -1;
}

/* A match replaces the instruction, ahead of a fetch fault */
static void apply_breakpoint(uint32_t pc, insn_t *in) {
  int comparator = breakpoint_match(pc);
  if (comparator < 0) return;
  in->cls = CLASS_TRIGGER;
  in->trigger_debug = (m->mbpctrl >> (MBPCTRL_ACTION_SHIFT + comparator)) & 1u;
  in->reads_rs1 = in->reads_rs2 = in->reads_rs3 = in->writes_rd = 0;
  in->rm = -1;
}

static void fetch_decode_raw(uint32_t pc, insn_t *in);

static void fetch_decode(uint32_t pc, insn_t *in) {
  fetch_decode_raw(pc, in);
  apply_breakpoint(pc, in);
}

static void fetch_decode_raw(uint32_t pc, insn_t *in) {
  memset(in, 0, sizeof(*in));
  uint32_t low, high;
  int low_status = fetch_half(pc, &low);
  if (low_status == 1) {
    in->cls = CLASS_FETCH_FAULT;
    in->length = 2;
    in->fetch_tval = pc;
    return;
  }
  if ((low & 3) != 3) {
    in->bits = low;
    in->length = 2;
    if (low_status) {
      in->cls = CLASS_FETCH_FAULT;
      in->fetch_tval = pc;
      in->fetch_ecc = low_status == 2;
      return;
    }
    in->expanded = expand_rvc(low);
    if (!in->expanded) {
      in->cls = CLASS_ILLEGAL;
      return;
    }
    decode32(in);
    return;
  }
  int high_status = fetch_half(pc + 2, &high);
  in->bits = low | high << 16;
  in->length = 4;
  if (low_status || high_status) {
    in->cls = CLASS_FETCH_FAULT;
    in->fetch_tval = low_status ? pc : pc + 2;
    in->fetch_ecc = (low_status ? low_status : high_status) == 2;
    if (high_status == 1) in->bits = low;
    return;
  }
  in->expanded = in->bits;
  decode32(in);
}

/* ------------------------------------------------------------------------ */
/* Slot cycles                                                              */
/* ------------------------------------------------------------------------ */

static uint32_t slot_count(int64_t real) {
  int64_t count = ((int64_t)m->slot_count_at_cycle0 + real) % SLOT_PERIOD;
  return (uint32_t)(count < 0 ? count + SLOT_PERIOD : count);
}

/* From the first blocked cycle of a core reset on the hart holds no slot and
   mtcmarb counts as strict */
static int blocked(int64_t real) { return m->block >= 0 && real >= m->block; }
static int slot_mode_at(int64_t real) { return m->mtcmarb && !blocked(real); }

static void segment_start(int64_t hart, int64_t real, int slot) {
  if (slot && !blocked(real) && slot_count(real) == SLOT_CYCLE) real++;
  if (blocked(real)) slot = 0;
  segment_t *next = &m->segment[m->segments % SEGMENT_RING];
  next->hart = hart;
  next->real = real;
  next->slot = slot;
  m->segments++;

  /* Slot mode ends at the block: the hart cycle that would come after a
     count of 15 there runs in the blocked cycle itself */
  if (slot && m->block > real) {
    int64_t n = m->block - real;
    segment_start(hart + n - (n + slot_count(real)) / SLOT_PERIOD, m->block, 0);
  }
}

/* Real cycle of a hart cycle. In slot mode the k-th hart cycle of a segment
   is the k-th cycle that is not a slot cycle, and 15 of every 16 are not. */
static int64_t real_cycle(int64_t hart) {
  const segment_t *found = NULL;
  for (int i = 1; i <= m->segments && i <= SEGMENT_RING; i++) {
    const segment_t *s = &m->segment[(m->segments - i) % SEGMENT_RING];
    if (s->hart <= hart) {
      found = s;
      break;
    }
  }
  if (!found) return hart;
  int64_t k = hart - found->hart;
  if (!found->slot) return found->real + k;
  return found->real + k + (k + slot_count(found->real)) / SLOT_CYCLE;
}

/* Hart cycle whose pipeline state is present in a real cycle. In a slot
   cycle that is the state the next unfrozen cycle works on. */
static int64_t hart_at(int64_t real) {
  const segment_t *found = NULL, *after = NULL;
  for (int i = 1; i <= m->segments && i <= SEGMENT_RING; i++) {
    const segment_t *s = &m->segment[(m->segments - i) % SEGMENT_RING];
    if (s->real <= real) {
      found = s;
      break;
    }
    after = s;
  }
  if (!found) return real;
  int64_t n = real - found->real;
  int64_t hart = found->slot ? found->hart + n - (n + slot_count(found->real)) / SLOT_PERIOD
                             : found->hart + n;

  /* Real cycles that a later segment skips (a frame check cycle, owed
     slots, a bus wait) hold the state of that segment's first cycle */
  if (after && hart > after->hart) hart = after->hart;
  return hart;
}

static int is_slot(int64_t real) { return real_cycle(hart_at(real)) != real; }

static int held_slot(int64_t real) {
  for (int i = 0; i < HELD_SLOT_RING && i < m->held_slots; i++)
    if (m->held_slot[i] == real) return 1;
  return 0;
}

/* Cycle of the next slave write into ITCM, -1 for none. In strict mode the
   port opens the slot at the first count of 15 at or after the write is
   due, in slot mode it takes the first slot, held ones included. A take
   that holds the slot places the write at the end of its window. */
static int64_t slave_slot(void) {
  while (m->slave_next < m->slave_writes && m->slave_write[m->slave_next].cancelled)
    m->slave_next++;
  if (!m->slot_phase_known || m->slave_next >= m->slave_writes) return -1;
  slave_write_t *write = &m->slave_write[m->slave_next];
  if (write->slot >= 0) return write->slot;
  int64_t due = write->due;
  if (write->after_previous) {
    if (m->slave_next == 0) return -1;
    due = m->slave_write[m->slave_next - 1].slot + 1;
    if (m->slave_write[m->slave_next - 1].cancelled) due++;
  }
  for (int64_t c = due; c < due + 4 * SLOT_PERIOD; c++) {
    if (!slot_mode_at(c) && slot_count(c) == SLOT_CYCLE) return c;
    if (slot_mode_at(c) && ((slot_count(c) == SLOT_CYCLE && is_slot(c)) || held_slot(c))) return c;
  }
  model_error("no slot found for the slave write pending from cycle %lld", (long long)due);
  return -1;
}

/* Hold windows: a take or chain in real cycle n holds off the slots of n to
   n + 7, a stacked take those of n to n + 10 and a stacked mret those of its
   WB cycles. Hart cycle `hart` runs in real cycle n, and the slots of
   `first` to `last` are owed. The counter takes them one a cycle from
   last + 1 on, a slot due meanwhile adding one, and hart cycle `resume`
   runs after them. Segments that later commits left behind `hart` are
   dropped first. */
static void slot_hold_window(int64_t hart, int64_t n, int64_t first, int64_t last, int64_t resume) {
  if (!m->slot_phase_known) {
    if (resume - hart != last + 1 - n || real_cycle(hart) != n) {
      segment_start(hart, n, 0);
      segment_start(resume, last + 1, 0);
    }
    return;
  }

  /* A block inside the window ends it, and the slots owed so far are taken
     from the first blocked cycle on. The hart cycle due there then waits for
     them. */
  int64_t earliest = n + (resume - hart);
  if (m->block >= first && m->block <= last) {
    if (m->block >= n && m->block < earliest) {
      resume = hart + (m->block - n);
      earliest = m->block;
    }
    last = m->block - 1;
  }

  /* A slave write due in the window takes the first owed slot. In strict
     mode only such a write makes a slot. */
  int owed = 0;
  int64_t write_slot = slave_slot();
  if (write_slot >= first && write_slot <= last) {
    owed += !slot_mode_at(write_slot);
    m->slave_write[m->slave_next].slot = last + 1;
    m->slave_write[m->slave_next].frozen = 1;
  }
  while (m->segments > 1 && m->segment[(m->segments - 1) % SEGMENT_RING].hart > hart)
    m->segments--;
  for (int64_t r = first; r <= last; r++) owed += slot_mode_at(r) && slot_count(r) == SLOT_CYCLE;

  int64_t real = last + 1;
  for (; owed > 0; owed--, real++) {
    if (slot_mode_at(real) && slot_count(real) == SLOT_CYCLE) owed++;
    m->held_slot[m->held_slots++ % HELD_SLOT_RING] = real;
  }
  if (real < earliest) real = earliest;
  segment_start(hart, n, 0);
  segment_start(resume, real, (int)m->mtcmarb);
}

/* The hart stands still from real cycle `start`, in which hart cycle `hart`
   would have begun, until start + latency */
static int irq_take_window(int64_t first, int64_t last, int *source);
static int64_t slave_slot(void);

static void bus_stall(int64_t hart, int64_t start) {
  /* The response is registered, so the access commits a cycle after it. A
     slot in that cycle, or a strict-mode slot for a slave write, moves the
     commit on, unless a take that was due in the wait or is due then holds
     it off. */
  int64_t resume = start + m->bus_latency + 1;
  int slot = m->slot_phase_known && slot_mode_at(resume);
  int write_slot = !slot && slave_slot() == resume;
  int source;
  int held = 0;
  if ((write_slot || (slot && slot_count(resume) == SLOT_CYCLE)) && !m->stepping &&
      !blocked(resume) && irq_take_window(start, resume, &source)) {
    held = slot;
    write_slot = 0;
  }
  if (write_slot) {
    segment_start(hart, resume + 1, 0);
    m->slave_write[m->slave_next].frozen = 1;
  } else if (held) {
    /* Held: the take's own segments follow at its entry */
    segment_start(hart, resume, 0);
    segment_start(hart + 1, resume + 1, 1);
  } else {
    segment_start(hart, resume, slot);
  }
  m->stall_valid = 1;
  m->stall_hart = hart;
  m->stall_start = start;
}

/* ------------------------------------------------------------------------ */
/* BTIC                                                                     */
/* ------------------------------------------------------------------------ */

static void btic_flush(void) {
  for (int i = 0; i < BTIC_ENTRIES; i++) m->btic[i].valid = 0;
}

/* Look up the target of a committed predicted-taken transfer and fill on a
   miss; returns 1 for a hit */
static int btic_access(uint32_t target) {
  uint32_t tag = target & ~1u;
  m->fill_pending = 0;
  m->fill_old_pointer = m->btic_pointer;
  for (int i = 0; i < BTIC_ENTRIES; i++)
    if (m->btic[i].valid && m->btic[i].tag == tag) return 1;

  int chosen = -1;
  for (int i = 0; i < BTIC_ENTRIES && chosen < 0; i++)
    if (m->btic[i].lock && m->btic[i].tag == tag) chosen = i;
  for (int i = 0; i < BTIC_ENTRIES && chosen < 0; i++) {
    int entry = (m->btic_pointer + i) % BTIC_ENTRIES;
    if (!m->btic[entry].lock) {
      chosen = entry;
      m->btic_pointer = (entry + 1) % BTIC_ENTRIES;
    }
  }
  if (chosen >= 0) {
    m->fill_pending = 1;
    m->fill_entry = chosen;
    m->fill_old = m->btic[chosen];
    m->btic[chosen].valid = 1;
    m->btic[chosen].tag = tag;
  }
  return 0;
}

/* Put back what the entry and the pointer held before the last miss */
static void btic_fill_drop(void) {
  if (!m->fill_pending) return;
  m->fill_pending = 0;
  m->btic[m->fill_entry] = m->fill_old;
  m->btic_pointer = m->fill_old_pointer;
}

/* A redirect that does not flush the transfer, or a slave flush, in real
   cycle `redirect` ends the stream of the last miss. Its fill counts only if
   the target issued (in hart cycle `issue`) before that cycle. */
static void btic_fill_end(int64_t redirect, int64_t issue) {
  if (m->fill_pending && redirect > real_cycle(issue)) m->fill_pending = 0;
  btic_fill_drop();
}

/* ------------------------------------------------------------------------ */
/* Slave writes into ITCM                                                   */
/* ------------------------------------------------------------------------ */

/* The write of real cycle `slot`: the word changes and the BTIC is flushed.
   In strict mode the slot is a frozen cycle that the segments do not know
   of yet, unless a take placed it. */
static void slave_write_apply(int64_t slot, int freeze_slot) {
  slave_write_t *write = &m->slave_write[m->slave_next];
  if (freeze_slot && !write->frozen && !slot_mode_at(slot)) {
    segment_start(hart_at(slot), slot + 1, 0);
    write->frozen = 1;
  }
  write->slot = slot;
  m->slave_next++;
  ecc_slave_slot(write);

  /* A read slot only freezes. A double error in the word ends the beat. */
  if (write->read) {
    if (word_bad(write->addr)) m->slave_write[m->slave_next].cancelled = 1;
    return;
  }

  /* The port merges every write of the word since its read, so the word is
     the current one with the beat's bytes on top */
  for (int i = 0; i < 8; i++)
    if ((write->strb >> i) & 1)
      m->itcm[write->addr - ITCM_BASE + i] = (uint8_t)(write->data >> (8 * i));
  m->itcm_bad[(write->addr - ITCM_BASE) / TCM_WORD_BYTES] = 0;
  if (write->strb & 0x0F) m->itcm_taint[(write->addr - ITCM_BASE) / 4] = 0;
  if (write->strb & 0xF0) m->itcm_taint[(write->addr - ITCM_BASE) / 4 + 1] = 0;
  btic_flush();
}

static int slave_next_is_read(void) {
  return slave_slot() >= 0 && m->slave_write[m->slave_next].read;
}

/* New stream after a slave write: a WB redirect to the next instruction
   anchored at hart cycle `anchor`. Every freeze due after it is cancelled. */
static void slave_restart(int64_t anchor) {
  for (int i = 0; i < FREEZE_RING; i++)
    if (m->freeze_cycle[i] > anchor) m->freeze_cycle[i] = -1;
  m->prev_valid = 1;
  if (m->prev_issue < anchor) m->prev_issue = anchor;
  m->prev_pairable = 0;
  m->slot_b = 0;
  if (m->new_stream && m->stream_anchor > anchor && m->stream_k >= K_WB_REDIRECT) return;
  m->new_stream = 1;
  m->stream_anchor = anchor;
  m->stream_k = K_WB_REDIRECT;
}

/* The first unfrozen cycle after a slave write's slot, in which the hart
   drops what it had and a halt is held back */
static int slave_refetch_cycle(int64_t n) {
  int64_t pending = slave_slot();
  for (int i = m->slave_next - 2; i <= m->slave_next; i++) {
    int64_t slot = i == m->slave_next ? pending : i >= 0 ? m->slave_write[i].slot : -1;
    if (slot < 0 || slot >= n || (i >= 0 && i < m->slave_writes && m->slave_write[i].read))
      continue;
    int64_t after = slot + 1;
    while (m->slot_phase_known && after < n && is_slot(after)) after++;
    if (after == n) return 1;
  }
  return 0;
}

/* Writes that land while the hart is halted, before real cycle `n` */
static void slave_writes_before(int64_t n) {
  for (int64_t slot = slave_slot(); slot >= 0 && slot < n; slot = slave_slot())
    slave_write_apply(slot, 1);
}

/* The write in `slot` flushes everything that had not committed. The slot
   is anchored like a WB cycle, so the first cycle after it counts. */
static void slave_refetch(int64_t slot) {
  ecc_wrong_path(m->pc, WRONG_PATH_INSNS);
  m->fill_pending = 0;
  slave_write_apply(slot, 1);
  slave_restart(hart_at(slot) - 1);
}

/* ------------------------------------------------------------------------ */
/* Interrupt controller                                                     */
/* ------------------------------------------------------------------------ */

/* The controller runs one cycle at a time behind the commits. irq_now holds
   the registers of irq_cycle, and writes, entries and mrets in that cycle go
   to irq_next, which becomes irq_now at the end of it. */

static uint64_t irq_rising(void) { return m->irq_line & ~m->irq_line_before; }

/* Pending bits in irq_cycle, as mirqpend reads them */
static uint64_t irq_pending(void) {
  uint64_t edge = (m->irq_now.edge_pending | irq_rising()) & m->irq_now.trigger;
  uint64_t level = m->irq_line & ~m->irq_now.trigger;
  return edge | level;
}

static irq_history_t *irq_history_at(int64_t cycle) {
  if (cycle < 0) return NULL;
  irq_history_t *entry = &m->irq_history[cycle % IRQ_HISTORY];
  return entry->cycle == cycle ? entry : NULL;
}

static void irq_mark_event(void) { m->irq_history[m->irq_cycle % IRQ_HISTORY].event = 1; }

/* Enter irq_cycle: new line levels, then the tree's view of this cycle */
static void irq_enter_cycle(void) {
  m->irq_line_before = m->irq_line;
  while (m->irq_next_event < m->irq_events &&
         m->irq_event[m->irq_next_event].cycle0 <= m->irq_cycle) {
    const irq_event_t *event = &m->irq_event[m->irq_next_event++];
    uint64_t bit = 1ull << event->source;
    m->irq_line = event->level ? m->irq_line | bit : m->irq_line & ~bit;
  }

  irq_history_t *entry = &m->irq_history[m->irq_cycle % IRQ_HISTORY];
  uint64_t candidates = irq_pending() & m->irq_now.enable;
  int best = -1;
  for (int source = 0; source < NUM_IRQ; source++) {
    if (!((candidates >> source) & 1)) continue;
    if (best < 0 || m->irq_now.priority[source] > m->irq_now.priority[best]) best = source;
  }
  uint32_t priority = best >= 0 ? m->irq_now.priority[best] : 0;
  entry->cycle = m->irq_cycle;
  entry->winner = best;
  entry->wake = candidates != 0;
  entry->request = best >= 0 && priority > m->irq_now.threshold && priority > m->irq_now.level;
  entry->chain = best >= 0 && priority > m->irq_now.threshold && priority > m->irq_now.saved;
  entry->event = 0;
}

static void irq_advance(int64_t cycle) {
  while (m->irq_cycle < cycle) {
    /* An edge in the cycle of a clear is a new event and stays pending */
    uint64_t edge = ((m->irq_now.edge_pending & ~m->irq_clear) | irq_rising()) & m->irq_now.trigger;
    m->irq_now = m->irq_next;
    m->irq_now.edge_pending = edge & m->irq_now.trigger;
    m->irq_next = m->irq_now;
    m->irq_clear = 0;
    m->irq_cycle++;
    irq_enter_cycle();
  }
}

/* req_o (or chain_o) in cycle n: the rule on the state of n - 2, unless an
   event in n - 2 or n - 1 emptied the tree */
static int irq_offered(int64_t n, int chain, int *source) {
  irq_advance(n);
  const irq_history_t *older = irq_history_at(n - 2);
  const irq_history_t *newer = irq_history_at(n - 1);
  if (!older || !newer || older->event || newer->event) return 0;
  if (!(chain ? older->chain : older->request)) return 0;
  *source = older->winner;
  return 1;
}

static int hart_irq_enabled(void) {
  return (m->mie & MIE_MEIE) && ((m->mstatus & MSTATUS_MIE) || m->priv == PRIV_U);
}

/* Enables as they stand when cycle n begins, before its commits */
static int irq_enabled_at(int64_t n) {
  return n == m->enable_cycle ? m->enable_at_start : hart_irq_enabled();
}

static int irq_take_at(int64_t n, int *source) {
  if (!m->irq_present || n == m->irq_block) return 0;
  int offered = irq_offered(n, 0, source);
  return offered && irq_enabled_at(n);
}

/* First cycle up to `last` in which an interrupt is taken, or -1 */
static int64_t irq_scan(int64_t last, int *source) {
  if (!m->irq_present) return -1;
  for (int64_t n = m->irq_checked + 1; n <= last; n++) {
    if (n == m->irq_forced) {
      *source = m->irq_forced_source;
      return n;
    }
    if (irq_take_at(n, source)) return n;
    m->irq_checked = n;
  }
  return -1;
}

/* A take in the WB cycle `last` of an instruction. When a peripheral access
   holds that WB cycle from `first` on, a take that would fall in first to
   last - 1 waits for last, and happens there only if the request is still
   there, with the source requested then (a level line may have dropped). */
static int irq_take_window(int64_t first, int64_t last, int *source) {
  if (!m->irq_present) return 0;
  if (m->irq_forced == last) {
    *source = m->irq_forced_source;
    return 1;
  }
  if (first == last) return irq_take_at(last, source);

  if (m->irq_checked < last - 1) m->irq_checked = last - 1;
  int found = irq_take_at(last, source);
  if (found) {
    m->irq_forced = last;
    m->irq_forced_source = *source;
  }
  return found;
}

/* Real commit cycle of a wfi that sits in WB from real cycle `first` on: the
   first cycle in which an interrupt is taken, or in which wake_o is high and
   the hart is not frozen by a slot. -1 when nothing can wake it. A halt in
   cycle `halt` (-1 for none) ends the wait there, and the controller is not
   run past it, so that the debug port reads its registers as they stand. */
static int64_t irq_wfi_commit(int64_t first, int64_t halt) {
  int64_t settled = m->irq_cycle + 4;
  if (m->irq_events > 0 && m->irq_event[m->irq_events - 1].cycle0 + 4 > settled)
    settled = m->irq_event[m->irq_events - 1].cycle0 + 4;
  for (int64_t n = first;; n++) {
    int source;
    if (halt >= 0 && n >= halt) return halt;
    if (irq_take_at(n, &source)) return n;
    const irq_history_t *entry = irq_history_at(n - 2);
    if (entry && entry->wake && !is_slot(n)) return n;
    if (n > settled + SLOT_PERIOD) return -1;
  }
}

static uint32_t irq_priority_read(int index) {
  uint32_t value = 0;
  for (int j = 0; j < 8; j++) value |= (uint32_t)m->irq_now.priority[8 * index + j] << (4 * j);
  return value;
}

static uint32_t irq_csr_read(uint32_t csr) {
  const irq_regs_t *regs = &m->irq_now;
  uint64_t pending = irq_pending();
  switch (csr) {
    case CSR_MIRQEN0: return (uint32_t)regs->enable;
    case CSR_MIRQEN1: return (uint32_t)(regs->enable >> 32);
    case CSR_MIRQPEND0: return (uint32_t)pending;
    case CSR_MIRQPEND1: return (uint32_t)(pending >> 32);
    case CSR_MIRQTRIG0: return (uint32_t)regs->trigger;
    case CSR_MIRQTRIG1: return (uint32_t)(regs->trigger >> 32);
    case CSR_MIRQTHRESH: return regs->threshold;
    case CSR_MIRQLEVEL: return regs->level | regs->saved << 4;
    case CSR_MIRQVEC: return regs->vector;
    case CSR_MIRQID: return regs->id;
    default: return irq_priority_read((int)(csr - CSR_MIRQPRIO0));
  }
}

static uint64_t replace_half(uint64_t old, uint32_t csr_low, uint32_t csr, uint32_t value) {
  if (csr == csr_low) return (old & ~0xFFFFFFFFull) | value;
  return (old & 0xFFFFFFFFull) | (uint64_t)value << 32;
}

/* Every write is an event: the tree empties and no take happens in this
   cycle */
static void irq_csr_write(uint32_t csr, uint32_t value, int64_t cycle) {
  irq_regs_t *next = &m->irq_next;
  switch (csr) {
    case CSR_MIRQEN0: case CSR_MIRQEN1:
      next->enable = replace_half(next->enable, CSR_MIRQEN0, csr, value);
      break;
    case CSR_MIRQPEND0: case CSR_MIRQPEND1:
      m->irq_clear |= replace_half(0, CSR_MIRQPEND0, csr, value) & m->irq_now.trigger;
      break;
    case CSR_MIRQTRIG0: case CSR_MIRQTRIG1:
      next->trigger = replace_half(next->trigger, CSR_MIRQTRIG0, csr, value);
      break;
    case CSR_MIRQTHRESH: next->threshold = value & 15u; break;
    case CSR_MIRQLEVEL:
      next->level = value & 15u;
      next->saved = (value >> 4) & 15u;
      break;
    case CSR_MIRQVEC: next->vector = value & ~3u; break;
    case CSR_MIRQID: break;
    default:
      for (int j = 0; j < 8; j++)
        next->priority[8 * (csr - CSR_MIRQPRIO0) + j] = (uint8_t)((value >> (4 * j)) & 15u);
      break;
  }
  irq_mark_event();
  m->irq_block = cycle;
}

/* Interrupt entry in real cycle n, the controller being in n. m->pc is the
   next instruction in program order that did not commit. The vector read
   happens now, since no store that could change it commits before the
   handler. */
static void irq_enter(int64_t n, int source, int chained) {
  int64_t hart = hart_at(n);
  int stacked = !chained && (m->mstack & MSTACK_EN);
  if (!chained) ecc_wrong_path(m->pc, WRONG_PATH_INSNS);

  /* A chain that ends a stacked mret's reads continues its hold window */
  if (stacked)
    slot_hold_window(hart, n, n, n + FRAME_CHECK, hart + FRAME_CHECK);
  else
    slot_hold_window(hart, n, chained && m->hold_from >= 0 ? m->hold_from : n,
                     n + IRQ_SLOT_HOLD - 1, hart + IRQ_SLOT_HOLD);
  m->hold_from = -1;
  m->fill_pending = 0;
  m->refetch_after_partner = 0;

  /* What the frame keeps from before the take */
  uint32_t saved_before = m->irq_next.saved;
  uint32_t mstack_before = m->mstack;
  uint32_t mstatus_before = m->mstatus;
  uint32_t priv_before = m->priv;

  if (!chained) m->irq_next.saved = m->irq_now.level;
  m->irq_next.level = m->irq_now.priority[source];
  m->irq_next.id = (uint32_t)source;
  m->irq_clear |= 1ull << source;
  irq_mark_event();
  m->irq_checked = n;
  m->irq_forced = -1;

  uint32_t status = m->mstatus & ~(MSTATUS_MIE | MSTATUS_MPIE | MSTATUS_MPP);
  if (m->mstatus & MSTATUS_MIE) status |= MSTATUS_MPIE;
  status |= m->priv << MSTATUS_MPP_SHIFT;
  m->mstatus = status;
  m->mepc = m->pc & ~1u;
  m->priv = PRIV_M;

  /* A bad vector entry gives an instruction access fault instead */
  uint32_t entry = m->irq_now.vector + 4u * (uint32_t)source;
  int vector_fault = !in_itcm(entry) || word_bad(entry);
  if (vector_fault) {
    if (in_itcm(entry)) ecc_pulse_record(n + IRQ_VECTOR_ECC_PULSE);
    m->mcause = CAUSE_FETCH_ACCESS;
    m->mtval = entry;
    m->pc = m->mtvec & ~3u;
  } else {
    m->mcause = MCAUSE_EXTERNAL;
    m->mtval = 0;
    m->pc = mem_read(entry, 4) & ~1u;
  }
  ecc_fetch_reach(entry);

  /* Frame bits: a chain keeps them, a take without a frame is a trap */
  uint32_t frame_tval = 0;
  int frame_fault = 0;
  if (stacked)
    frame_fault = stack_enter(n, saved_before, mstack_before, mstatus_before, priv_before,
                              vector_fault, &frame_tval);
  else if (!chained)
    m->mstack = mstack_after_trap(m->mstack);

  /* Everything younger is flushed: its freezes, a running divide */
  for (int i = 0; i < FREEZE_RING; i++)
    if (m->freeze_cycle[i] > hart) m->freeze_cycle[i] = -1;
  m->div_block_until = -1;
  m->prev_valid = 1;
  m->prev_issue = hart + IRQ_HANDLER_ISSUE - 1;
  m->debug_hold_until = n + (stacked ? FRAME_CHECK : IRQ_HANDLER_ISSUE);
  m->prev_pairable = 0;
  m->slot_b = 0;
  m->new_stream = 1;
  m->stream_anchor = hart + IRQ_HANDLER_ISSUE - 1;
  m->stream_k = 0;
  if (stacked) m->frame_mem_wait = hart + FRAME_MEM_WAIT;

  /* A frame fault is taken in WB in the first cycle the hart moves after
     the frame check cycle, ahead of the handler's first commit. It is known
     here already, because nothing the handler does can change it. Its
     mepc, mstatus and levels are the take's. */
  if (frame_fault) {
    int64_t fault = hart + FRAME_CHECK;
    ecc_wrong_path(m->pc, WRONG_PATH_INSNS);
    m->mcause = CAUSE_STORE_ACCESS;
    m->mtval = frame_tval;
    m->pc = m->mtvec & ~3u;
    m->prev_issue = fault;
    m->stream_anchor = fault;
    m->stream_k = K_WB_REDIRECT;
    m->debug_hold_until = real_cycle(fault);
  }
}

/* ------------------------------------------------------------------------ */
/* Counters and CSRs                                                        */
/* ------------------------------------------------------------------------ */

/* mcycle value in cycle `cycle`, counting on while not inhibited */
static uint64_t mcycle_at(int64_t cycle) {
  if (m->mcountinhibit & 1u) return m->mcycle;
  return m->mcycle + (uint64_t)(cycle - m->mcycle_at);
}

static void mcycle_sync(int64_t cycle) {
  m->mcycle = mcycle_at(cycle);
  m->mcycle_at = cycle;
}

static int irq_csr(uint32_t csr) {
  return (csr >= CSR_MIRQEN0 && csr <= CSR_MIRQID) || (csr >= CSR_MIRQPRIO0 && csr <= CSR_MIRQPRIO7);
}

static int csr_exists(uint32_t csr) {
  if (m->irq_present && irq_csr(csr)) return 1;
  if (csr >= 0x3A0 && csr <= 0x3A3) return 1;
  if (csr >= 0x3B0 && csr <= 0x3BF) return 1;
  if (csr >= 0x323 && csr <= 0x33F) return 1;
  if (csr >= CSR_MBPADDR0 && csr <= CSR_MBPCTRL) return 1;
  if (csr >= CSR_DCSR && csr <= CSR_DSCRATCH0) return m->halted;
  if (csr >= CSR_FFLAGS && csr <= CSR_FCSR) return 1;
  if ((csr >= 0xB03 && csr <= 0xB1F) || (csr >= 0xB83 && csr <= 0xB9F)) return 1;
  if ((csr >= 0xC03 && csr <= 0xC1F) || (csr >= 0xC83 && csr <= 0xC9F)) return 1;
  switch (csr) {
    case 0x300: case 0x301: case 0x304: case 0x305: case 0x306: case 0x310: case 0x320:
    case 0x340: case 0x341: case 0x342: case 0x343: case 0x344:
    case 0x7C0: case 0x7C1: case 0x7C8: case 0x7C9: case 0x7D0: case 0x7D1: case 0x7D2: case 0x7D3:
    case 0xB00: case 0xB02: case 0xB80: case 0xB82:
    case 0xC00: case 0xC02: case 0xC80: case 0xC82:
    case 0xF11: case 0xF12: case 0xF13: case 0xF14: case 0xF15: case 0xFC0:
      return 1;
    default:
      return 0;
  }
}

/* The mcounteren bit that guards a user counter, -1 for none */
static int user_counter_bit(uint32_t csr) {
  uint32_t index = csr & 0x1F;
  if ((csr & 0xF60) != 0xC00) return -1;
  return (int)index;
}

static int csr_legal(uint32_t csr, int write) {
  if (!csr_exists(csr)) return 0;
  if (m->priv < bits(csr, 9, 8)) return 0;
  if (write && bits(csr, 11, 10) == 3) return 0;
  int bit = user_counter_bit(csr);
  if (bit >= 0 && m->priv == PRIV_U) {
    if (bit > 6 || !((COUNTER_MASK >> bit) & 1u)) return 0;
    if (!((m->mcounteren >> bit) & 1u)) return 0;
  }
  return 1;
}

static uint64_t counter_value(int index, int64_t cycle) {
  switch (index) {
    case 0: return mcycle_at(cycle);
    case 2: return m->minstret;
    case 3: case 4: case 5: return m->hpm[index - 3];
    case 6: return ecc_slot_counter(cycle);
    default: return 0;
  }
}

/* Read a CSR in WB cycle `cycle`; flags say what a comparison may trust */
static uint32_t csr_read(uint32_t csr, int64_t cycle, int *unknown, int *taint) {
  *unknown = 0;
  *taint = 1;
  if ((csr & 0xF60) == 0xB00 || (csr & 0xF60) == 0xC00) {
    int index = csr & 0x1F;
    uint64_t value = counter_value(index, cycle);
    if (index == 5 || index == 6) *unknown = ecc_counter_unknown(index);
    return (csr & 0x80) ? (uint32_t)(value >> 32) : (uint32_t)value;
  }
  if (csr >= 0x3A0 && csr <= 0x3A3) {
    int base = (csr - 0x3A0) * 4;
    return m->pmpcfg[base] | m->pmpcfg[base + 1] << 8 | m->pmpcfg[base + 2] << 16 |
           (uint32_t)m->pmpcfg[base + 3] << 24;
  }
  if (csr >= 0x3B0 && csr <= 0x3BF) return m->pmpaddr[csr - 0x3B0];
  if (csr >= CSR_MBPADDR0 && csr <= CSR_MBPADDR3) return m->mbpaddr[csr - CSR_MBPADDR0];
  if (m->irq_present && irq_csr(csr)) return irq_csr_read(csr);
  if (csr >= 0x323 && csr <= 0x326) return csr - 0x322;
  if (csr >= 0x327 && csr <= 0x33F) return 0;
  switch (csr) {
    case CSR_FFLAGS: *taint = 0; return m->fflags;
    case CSR_FRM: *taint = 0; return m->frm;
    case CSR_FCSR: *taint = 0; return m->frm << FRM_SHIFT | m->fflags;
    case 0x300: return m->mstatus;
    case 0x301: return MISA_VALUE;
    case 0x304: *taint = 0; return m->mie;
    case 0x305: *taint = 0; return m->mtvec;
    case 0x306: return m->mcounteren;
    case 0x310: return 0;
    case 0x320: return m->mcountinhibit;
    case 0x340: *taint = 0; return m->mscratch;
    case 0x341: *taint = 0; return m->mepc;
    case 0x342: *taint = 0; return m->mcause;
    case 0x343: *taint = 0; return m->mtval;
    case CSR_MIP: {
      /* MEIP is the controller's request in the read's WB cycle */
      int source;
      if (!m->irq_present) return 0;
      return irq_offered(cycle, 0, &source) ? MIE_MEIE : 0;
    }
    case CSR_MBTICSEL: return m->mbticsel;
    case CSR_MBTICTAG: {
      /* Tag bits 31:2, valid bit 1, lock bit 0 */
      const btic_entry_t *entry = &m->btic[m->mbticsel];
      return (entry->tag & ~3u) | (uint32_t)entry->valid << 1 | (uint32_t)entry->lock;
    }
    case CSR_MTCMARB: return m->mtcmarb;
    case CSR_MSTACK: return m->mstack;
    case CSR_MBPCTRL: return m->mbpctrl;
    case CSR_DCSR: return DCSR_XDEBUGVER | m->dcsr;
    case CSR_DPC: return m->dpc;
    case CSR_DSCRATCH0: return m->dscratch0;
    case CSR_MSLOTCNT:
      if (m->slot_phase_known) return slot_count(cycle);
      *unknown = 1;
      return 0;
    case 0x7D0: case 0x7D1: case 0x7D2: case 0x7D3:
      return ecc_capture_read(csr, unknown);
    case 0xF11: case 0xF12: case 0xF15: return 0;
    case 0xF13: return MIMPID_VALUE;
    case 0xF14: *taint = 0; return m->hart_id;
    default: return 0;
  }
}

static int pmp_entry_locked(int entry) { return (m->pmpcfg[entry] >> 7) & 1; }

static void pmp_write_cfg(int entry, uint8_t value) {
  if (pmp_entry_locked(entry)) return;
  value &= 0x9F;
  if ((value & 3) == 2) value &= (uint8_t)~2u;
  m->pmpcfg[entry] = value;
}

static void pmp_write_addr(int entry, uint32_t value) {
  if (pmp_entry_locked(entry)) return;
  if (entry < 15 && pmp_entry_locked(entry + 1) && ((m->pmpcfg[entry + 1] >> 3) & 3) == 1) return;
  m->pmpaddr[entry] = value & 0x3FFFFFFFu;
}

/* Write a CSR in WB cycle `cycle` (the new value holds from cycle+1) */
static void csr_write(uint32_t csr, uint32_t value, int64_t cycle, int *counted_minstret) {
  if ((csr & 0xF60) == 0xB00) {
    int index = csr & 0x1F;
    int high = (csr & 0x80) != 0;
    uint64_t *target;
    uint64_t next;
    if (index == 0) {
      next = mcycle_at(cycle) + ((m->mcountinhibit & 1u) ? 0 : 1);
      next = high ? (next & 0xFFFFFFFFull) | (uint64_t)value << 32
                  : (next & ~0xFFFFFFFFull) | value;
      m->mcycle = next;
      m->mcycle_at = cycle + 1;
      return;
    }
    if (index == 2) {
      target = &m->minstret;
      *counted_minstret = 0;
    } else if (index >= 3 && index <= 6) {
      ecc_counter_write(index, high, cycle);
      target = &m->hpm[index - 3];
    } else {
      return;
    }
    *target = high ? (*target & 0xFFFFFFFFull) | (uint64_t)value << 32
                   : (*target & ~0xFFFFFFFFull) | value;
    return;
  }
  if (csr >= 0x3A0 && csr <= 0x3A3) {
    for (int i = 0; i < 4; i++) pmp_write_cfg((csr - 0x3A0) * 4 + i, (uint8_t)(value >> (8 * i)));
    return;
  }
  if (csr >= 0x3B0 && csr <= 0x3BF) {
    pmp_write_addr(csr - 0x3B0, value);
    return;
  }
  if (m->irq_present && irq_csr(csr)) {
    irq_csr_write(csr, value, cycle);
    return;
  }
  ecc_capture_clear(csr);
  switch (csr) {
    case CSR_FFLAGS: m->fflags = value & FFLAGS_MASK; break;
    case CSR_FRM: m->frm = value & FRM_MASK; break;
    case CSR_FCSR:
      m->fflags = value & FFLAGS_MASK;
      m->frm = (value >> FRM_SHIFT) & FRM_MASK;
      break;
    case 0x300: {
      uint32_t mpp = (value & MSTATUS_MPP) >> MSTATUS_MPP_SHIFT;
      uint32_t keep = m->mstatus & MSTATUS_MPP;
      uint32_t next = value & (MSTATUS_MIE | MSTATUS_MPIE | MSTATUS_MPRV);
      next |= (mpp == 0 || mpp == 3) ? (mpp << MSTATUS_MPP_SHIFT) : keep;
      m->mstatus = next;
      break;
    }
    case 0x304: m->mie = value & (1u << 11); break;
    case 0x305: m->mtvec = value & ~3u; break;
    case 0x306: m->mcounteren = value & COUNTER_MASK; break;
    case 0x320:
      mcycle_sync(cycle + 1);
      ecc_counter_write(0, 0, cycle);
      m->mcountinhibit = value & COUNTER_MASK;
      break;
    case 0x340: m->mscratch = value; break;
    case 0x341: m->mepc = value & ~1u; break;
    case 0x342: m->mcause = value & 0x8000001Fu; break;
    case 0x343: m->mtval = value; break;
    case CSR_MBTICSEL: m->mbticsel = value & (BTIC_ENTRIES - 1); break;
    case CSR_MBPADDR0: case CSR_MBPADDR0 + 1: case CSR_MBPADDR0 + 2: case CSR_MBPADDR3:
      m->mbpaddr[csr - CSR_MBPADDR0] = value & ~1u;
      break;
    case CSR_MBPCTRL: m->mbpctrl = value & MBPCTRL_MASK; break;
    case CSR_DCSR: {
      uint32_t prv = value & DCSR_PRV;
      uint32_t next = (m->dcsr & (DCSR_CAUSE | DCSR_PRV)) | (value & DCSR_WRITABLE);
      if (prv == PRIV_U || prv == PRIV_M) next = (next & ~DCSR_PRV) | prv;
      m->dcsr = next;
      break;
    }
    case CSR_DPC: m->dpc = value & ~1u; break;
    case CSR_DSCRATCH0: m->dscratch0 = value; break;
    case CSR_MBTICTAG: {
      btic_entry_t *entry = &m->btic[m->mbticsel];
      entry->tag = value & ~1u;
      entry->lock = value & 1u;
      entry->valid = 0;
      break;
    }
    case CSR_MSTACK: m->mstack = value & MSTACK_MASK; break;
    case CSR_MTCMARB:
      value &= 1u;
      if (value == m->mtcmarb) break;
      if (m->slot_phase_known)
        segment_start(m->wb_hart + 1, cycle + 1, (int)value);
      else if (value)
        fprintf(stderr, "ams_model: warning: the slot counter's phase is not known, so "
                        "commit cycles from cycle %lld on are not predicted\n",
                (long long)cycle + 1);
      m->mtcmarb = value;
      break;
    default: break; /* read-only fields, captures and ignored writes */
  }
}

/* CSR writes that make the hart refetch from WB */
static int csr_refetches(uint32_t csr) {
  if (csr == 0x300 || csr == 0x310 || csr == 0x304) return 1;
  if (csr >= 0x3A0 && csr <= 0x3BF) return csr <= 0x3A3 || csr >= 0x3B0;
  if (csr >= 0x7C0 && csr <= 0x7FF) return 1;
  if (csr >= 0xBC0 && csr <= 0xBFF) return 1;
  return 0;
}

/* ------------------------------------------------------------------------ */
/* Issue timing                                                             */
/* ------------------------------------------------------------------------ */

static int is_frozen(int64_t cycle) {
  return m->freeze_cycle[(uint64_t)cycle % FREEZE_RING] == cycle;
}

static void freeze(int64_t cycle) { m->freeze_cycle[(uint64_t)cycle % FREEZE_RING] = cycle; }

static int issues_alone(const insn_t *in) {
  switch (in->cls) {
    case CLASS_CSR: case CLASS_FENCE: case CLASS_FENCE_I: case CLASS_SYSTEM:
    case CLASS_ILLEGAL: case CLASS_FETCH_FAULT: case CLASS_TRIGGER:
      return 1;
    default:
      return 0;
  }
}

static int is_mem(const insn_t *in) { return in->cls == CLASS_LOAD || in->cls == CLASS_STORE; }
static int is_muldiv(const insn_t *in) { return in->cls == CLASS_MUL || in->cls == CLASS_DIV; }
static int is_fp(const insn_t *in) { return in->cls == CLASS_FP || in->cls == CLASS_FP_DIV; }

/* Divides and fdiv.s, fsqrt.s: 18 cycles, nothing issues meanwhile */
static int is_long(const insn_t *in) { return in->cls == CLASS_DIV || in->cls == CLASS_FP_DIV; }
static int is_transfer(const insn_t *in) {
  return in->cls == CLASS_BRANCH || in->cls == CLASS_JAL || in->cls == CLASS_JALR;
}

static int backward_branch(const insn_t *in) { return (in->expanded >> 31) & 1; }

static int ends_group(const insn_t *in) {
  return in->cls == CLASS_JAL || in->cls == CLASS_JALR || is_long(in) ||
         (in->cls == CLASS_BRANCH && backward_branch(in));
}

static int sources_ready(const insn_t *in, int64_t cycle) {
  if (in->reads_rs1 && m->ready[in->rs1] > cycle) return 0;
  if (in->reads_rs2 && m->ready[in->rs2] > cycle) return 0;
  if (in->reads_rs3 && m->ready[in->rs3] > cycle) return 0;
  return 1;
}

/* A dynamic-rm instruction waits while a CSR write of frm or fcsr is in EX,
   MEM or WB */
static int frm_rule_ok(const insn_t *in, int64_t cycle) {
  return in->rm != RM_DYNAMIC || cycle > m->frm_write_issue + FRM_WRITE_SHADOW;
}

/* Also no load or store in w+7 and w+8 of a stacked take */
static int store_rule_ok(const insn_t *in, int64_t cycle) {
  if (is_mem(in) && cycle >= m->frame_mem_wait && cycle <= m->frame_mem_wait + 1) return 0;
  return !(is_mem(in) && m->last_store_issue == cycle - 1);
}

static int released(int64_t cycle) {
  if (!m->new_stream) return 1;
  int unfrozen = 0;
  for (int64_t c = m->stream_anchor + 1; c < cycle; c++) unfrozen += !is_frozen(c);
  return unfrozen >= m->stream_k;
}

/* The instruction joins the previous one as slot B */
static int pairs_with_previous(const insn_t *in) {
  if (!m->prev_valid || !m->prev_pairable || m->new_stream || issues_alone(in)) return 0;
  int64_t cycle = m->prev_issue;
  int conflict = (is_mem(in) && m->prev_mem) || (is_muldiv(in) && m->prev_muldiv) ||
                 (is_transfer(in) && m->prev_branch) || (is_fp(in) && m->prev_fp);
  if (m->prev_rd) {
    if (in->reads_rs1 && in->rs1 == m->prev_rd) conflict = 1;
    if (in->reads_rs2 && in->rs2 == m->prev_rd) conflict = 1;
    if (in->reads_rs3 && in->rs3 == m->prev_rd) conflict = 1;
    if (in->writes_rd && in->rd == m->prev_rd) conflict = 1;
  }
  return !conflict && sources_ready(in, cycle) && store_rule_ok(in, cycle) &&
         frm_rule_ok(in, cycle);
}

/* The next instruction in program order joins this one, which has just been
   scheduled as slot A, and is a peripheral access that goes out */
static int bus_access_of(const insn_t *in, uint32_t *addr);

static int partner_goes_out(const insn_t *in, int64_t issue) {
  if (m->slot_b || issues_alone(in) || ends_group(in) || !m->bus_present) return 0;
  int prev_valid = m->prev_valid, prev_pairable = m->prev_pairable, prev_rd = m->prev_rd;
  int prev_mem = m->prev_mem, prev_muldiv = m->prev_muldiv, prev_branch = m->prev_branch;
  int prev_fp = m->prev_fp;
  int new_stream = m->new_stream;
  int64_t prev_issue = m->prev_issue;

  m->prev_valid = 1;
  m->prev_issue = issue;
  m->prev_pairable = 1;
  m->prev_rd = in->writes_rd ? in->rd : 0;
  m->prev_mem = is_mem(in);
  m->prev_muldiv = is_muldiv(in);
  m->prev_branch = is_transfer(in);
  m->prev_fp = is_fp(in);
  m->new_stream = 0;
  insn_t next;
  uint32_t addr;
  fetch_decode(m->pc + in->length, &next);
  int result = pairs_with_previous(&next) && bus_access_of(&next, &addr);

  m->prev_valid = prev_valid;
  m->prev_pairable = prev_pairable;
  m->prev_rd = prev_rd;
  m->prev_mem = prev_mem;
  m->prev_muldiv = prev_muldiv;
  m->prev_branch = prev_branch;
  m->prev_fp = prev_fp;
  m->new_stream = new_stream;
  m->prev_issue = prev_issue;
  return result;
}

/* Issue cycle of the next instruction in program order */
static int64_t schedule(const insn_t *in) {
  if (pairs_with_previous(in)) {
    m->slot_b = 1;
    return m->prev_issue;
  }

  int64_t cycle = m->prev_issue + 1;
  while (is_frozen(cycle) || cycle <= m->div_block_until || !sources_ready(in, cycle) ||
         !store_rule_ok(in, cycle) || !frm_rule_ok(in, cycle) || !released(cycle))
    cycle++;
  m->slot_b = 0;
  return cycle;
}

/* ------------------------------------------------------------------------ */
/* Execute                                                                  */
/* ------------------------------------------------------------------------ */

typedef struct {
  int trap;
  uint32_t cause, tval;
  int rd_we;
  uint32_t rd_value;
  int rd_taint, rd_unknown;
  int mem_we;
  uint32_t mem_addr, mem_data;
  int mem_strb;
  int itcm_access; /* 1 load, 2 store */
  uint32_t tcm_addr; /* a load or store that reads a TCM word */
  uint32_t next_pc;
  redirect_t redirect;
  int diverge;
  int counted_minstret;
  int event_ex_redirect;
  int btic_lookup; /* a predicted-taken transfer that was taken */
  int btic_flush;
  int mret;         /* an mret that returns */
  int mret_enabled; /* and would return with interrupts enabled */
  int bus;          /* it went out on the master port */
  bus_access_t bus_access;
  int ecc_fault;    /* the trap comes from an uncorrectable TCM word */
} outcome_t;

static uint32_t mul_high(int64_t a, int64_t b) { return (uint32_t)((uint64_t)(a * b) >> 32); }

static uint32_t alu(uint32_t w, uint32_t a, uint32_t b) {
  int f3 = bits(w, 14, 12);
  int alt = bits(w, 30, 30) && ((w & 0x7F) == 0x33 || f3 == 5);
  switch (f3) {
    case 0: return alt ? a - b : a + b;
    case 1: return a << (b & 31);
    case 2: return (int32_t)a < (int32_t)b;
    case 3: return a < b;
    case 4: return a ^ b;
    case 5: return alt ? (uint32_t)((int32_t)a >> (b & 31)) : a >> (b & 31);
    case 6: return a | b;
    default: return a & b;
  }
}

static uint32_t muldiv(int f3, uint32_t a, uint32_t b) {
  int32_t sa = (int32_t)a, sb = (int32_t)b;
  switch (f3) {
    case 0: return a * b;
    case 1: return mul_high(sa, sb);
    case 2: return mul_high(sa, (int64_t)(uint64_t)b);
    case 3: return (uint32_t)(((uint64_t)a * (uint64_t)b) >> 32);
    case 4:
      if (b == 0) return 0xFFFFFFFFu;
      if (sa == INT32_MIN && sb == -1) return a;
      return (uint32_t)(sa / sb);
    case 5: return b == 0 ? 0xFFFFFFFFu : a / b;
    case 6:
      if (b == 0) return a;
      if (sa == INT32_MIN && sb == -1) return 0;
      return (uint32_t)(sa % sb);
    default: return b == 0 ? a : a % b;
  }
}

static int branch_taken(int f3, uint32_t a, uint32_t b) {
  switch (f3) {
    case 0: return a == b;
    case 1: return a != b;
    case 4: return (int32_t)a < (int32_t)b;
    case 5: return (int32_t)a >= (int32_t)b;
    case 6: return a < b;
    default: return a >= b;
  }
}

static void raise_trap(outcome_t *out, uint32_t cause, uint32_t tval) {
  out->trap = 1;
  out->cause = cause;
  out->tval = tval;
}

/* Address of a load or store that goes out on the master port: aligned, in
   peripheral space and with the bus built in */
static int bus_access_of(const insn_t *in, uint32_t *addr) {
  uint32_t w = in->expanded;
  int32_t offset;
  if (!m->bus_present) return 0;
  if (in->cls == CLASS_LOAD) offset = sign_extend(bits(w, 31, 20), 12);
  else if (in->cls == CLASS_STORE) offset = sign_extend(bits(w, 31, 25) << 5 | bits(w, 11, 7), 12);
  else return 0;
  int size = 1 << (bits(w, 14, 12) & 3);
  *addr = m->x[in->rs1] + (uint32_t)offset;
  return !(*addr & (size - 1)) && in_periph(*addr) &&
         pmp_allow(*addr, data_priv(), in->cls == CLASS_LOAD ? PMP_R : PMP_W);
}

/* Privilege of data accesses, as AxPROT[0] shows it */
static int data_privileged(void) {
  uint32_t priv = m->priv;
  if (priv == PRIV_M && (m->mstatus & MSTATUS_MPRV))
    priv = (m->mstatus & MSTATUS_MPP) >> MSTATUS_MPP_SHIFT;
  return priv == PRIV_M;
}

/* A load or store on the master port; its error is an access fault */
static void bus_execute(const insn_t *in, uint32_t addr, outcome_t *out) {
  uint32_t w = in->expanded;
  int f3 = bits(w, 14, 12);
  int size = 1 << (f3 & 3);
  int shift = 8 * (addr & 3);
  uint32_t mask = (size == 4 ? 0xFFFFFFFFu : (1u << (8 * size)) - 1u) << shift;
  bus_access_t *access = &out->bus_access;

  out->bus = 1;
  access->write = in->cls == CLASS_STORE;
  access->addr = addr;
  access->size = f3 & 3;
  access->prot = data_privileged();
  access->strb = access->write ? ((1 << size) - 1) << (addr & 3) : 0;
  access->wdata = access->write ? (m->x[in->rs2] << shift) & mask : 0;
  access->resp = bus_response(addr);
  if (access->resp != BUS_RESP_OKAY) {
    raise_trap(out, access->write ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS, addr);
    return;
  }
  if (access->write) {
    bus_set_word(addr & ~3u, access->wdata, mask);
    out->mem_we = 1;
    out->mem_addr = addr;
    out->mem_strb = access->strb;
    out->mem_data = access->wdata;
    return;
  }
  uint32_t value = (bus_word(addr & ~3u) & mask) >> shift;
  if (f3 == 0) value = (uint32_t)sign_extend(value, 8);
  if (f3 == 1) value = (uint32_t)sign_extend(value, 16);
  out->rd_value = value;
  out->rd_we = in->writes_rd;
  out->rd_taint = 1;
}

static void execute(const insn_t *in, int64_t wb, outcome_t *out) {
  uint32_t pc = m->pc;
  uint32_t w = in->expanded;
  uint32_t a = m->x[in->rs1];
  uint32_t b = m->x[in->rs2];
  int source_taint = (in->reads_rs1 && m->x_taint[in->rs1]) || (in->reads_rs2 && m->x_taint[in->rs2]);
  int32_t imm_i = sign_extend(bits(w, 31, 20), 12);
  int f3 = bits(w, 14, 12);

  memset(out, 0, sizeof(*out));
  out->next_pc = pc + in->length;
  out->counted_minstret = 1;
  out->rd_taint = source_taint;

  switch (in->cls) {
    case CLASS_FETCH_FAULT:
      raise_trap(out, CAUSE_FETCH_ACCESS, in->fetch_tval);
      out->ecc_fault = in->fetch_ecc;
      return;
    case CLASS_ILLEGAL:
      raise_trap(out, CAUSE_ILLEGAL, in->bits);
      return;
    case CLASS_TRIGGER:
      raise_trap(out, CAUSE_BREAKPOINT, pc);
      return;
    case CLASS_ALU: {
      int opcode = w & 0x7F;
      if (opcode == 0x37) {
        out->rd_value = w & 0xFFFFF000u;
      } else if (opcode == 0x17) {
        out->rd_value = pc + (w & 0xFFFFF000u);
      } else if (opcode == 0x13) {
        out->rd_value = alu(w, a, (f3 == 1 || f3 == 5) ? bits(w, 24, 20) : (uint32_t)imm_i);
      } else {
        out->rd_value = alu(w, a, b);
      }
      out->rd_we = in->writes_rd;
      return;
    }
    case CLASS_MUL:
    case CLASS_DIV:
      out->rd_value = muldiv(f3, a, b);
      out->rd_we = in->writes_rd;
      return;
    case CLASS_FP:
    case CLASS_FP_DIV: {
      /* Flags accrue at commit, so a flushed float instruction leaves none */
      uint32_t raised;
      int rm = in->rm == RM_DYNAMIC ? (int)m->frm : in->rm;
      out->rd_value = ams_model_fpu_op(in->fp_op, rm < 0 ? AMS_FPU_RNE : rm, a, b, m->x[in->rs3],
                                       &raised);
      out->rd_we = in->writes_rd;
      out->rd_taint = source_taint || (in->reads_rs3 && m->x_taint[in->rs3]);
      m->fflags |= raised & FFLAGS_MASK;
      return;
    }
    case CLASS_JAL: {
      uint32_t imm = bits(w, 31, 31) << 20 | bits(w, 19, 12) << 12 | bits(w, 20, 20) << 11 |
                     bits(w, 30, 21) << 1;
      out->rd_value = pc + in->length;
      out->rd_we = in->writes_rd;
      out->rd_taint = 0;
      out->next_pc = pc + (uint32_t)sign_extend(imm, 21);
      out->redirect = REDIRECT_TAKEN;
      out->btic_lookup = 1;
      return;
    }
    case CLASS_JALR:
      out->rd_value = pc + in->length;
      out->rd_we = in->writes_rd;
      out->rd_taint = 0;
      out->next_pc = (a + (uint32_t)imm_i) & ~1u;
      out->redirect = REDIRECT_EX;
      out->event_ex_redirect = 1;
      out->diverge = source_taint;
      return;
    case CLASS_BRANCH: {
      uint32_t imm = bits(w, 31, 31) << 12 | bits(w, 7, 7) << 11 | bits(w, 30, 25) << 5 |
                     bits(w, 11, 8) << 1;
      int taken = branch_taken(f3, a, b);
      int backward = backward_branch(in);
      if (taken) out->next_pc = pc + (uint32_t)sign_extend(imm, 13);
      if (backward) {
        out->redirect = taken ? REDIRECT_TAKEN : REDIRECT_EX;
        out->btic_lookup = taken;
        out->event_ex_redirect = !taken;
      } else if (taken) {
        out->redirect = REDIRECT_EX;
        out->event_ex_redirect = 1;
      }
      out->diverge = source_taint;
      return;
    }
    case CLASS_LOAD: {
      uint32_t addr = a + (uint32_t)imm_i;
      int size = 1 << (f3 & 3);
      out->diverge = m->x_taint[in->rs1];
      if (addr & (size - 1)) {
        raise_trap(out, CAUSE_LOAD_MISALIGNED, addr);
        return;
      }
      if (in_periph(addr) && m->bus_present) {
        bus_execute(in, addr, out);
        return;
      }
      if (!in_itcm(addr) && !in_dtcm(addr)) {
        raise_trap(out, CAUSE_LOAD_ACCESS, addr);
        return;
      }
      if (in_itcm(addr)) out->itcm_access = 1;
      out->tcm_addr = addr;
      if (word_bad(addr) || !pmp_allow(addr, data_priv(), PMP_R)) {
        raise_trap(out, CAUSE_LOAD_ACCESS, addr);
        out->ecc_fault = word_bad(addr);
        return;
      }
      uint32_t value = mem_read(addr, size);
      if (f3 == 0) value = (uint32_t)sign_extend(value, 8);
      if (f3 == 1) value = (uint32_t)sign_extend(value, 16);
      out->rd_value = value;
      out->rd_we = in->writes_rd;
      out->rd_taint = *taint_ptr(addr & ~3u) || source_taint;
      return;
    }
    case CLASS_STORE: {
      uint32_t addr = a + (uint32_t)sign_extend(bits(w, 31, 25) << 5 | bits(w, 11, 7), 12);
      int size = 1 << (f3 & 3);
      out->diverge = m->x_taint[in->rs1];
      if (addr & (size - 1)) {
        raise_trap(out, CAUSE_STORE_MISALIGNED, addr);
        return;
      }
      if (in_periph(addr) && m->bus_present) {
        bus_execute(in, addr, out);
        return;
      }
      if (!in_itcm(addr) && !in_dtcm(addr)) {
        raise_trap(out, CAUSE_STORE_ACCESS, addr);
        return;
      }
      if (in_itcm(addr)) out->itcm_access = 2;
      out->tcm_addr = addr;
      if (word_bad(addr) || !pmp_allow(addr, data_priv(), PMP_W)) {
        raise_trap(out, CAUSE_STORE_ACCESS, addr);
        out->ecc_fault = word_bad(addr);
        return;
      }
      uint32_t data = size == 4 ? b : b & ((1u << (8 * size)) - 1u);
      mem_write(addr, size, data);
      *taint_ptr(addr & ~3u) = m->x_taint[in->rs2];
      out->mem_we = 1;
      out->mem_addr = addr;
      out->mem_strb = ((1 << size) - 1) << (addr & 3);
      out->mem_data = data << (8 * (addr & 3));
      if (in_itcm(addr)) {
        out->redirect = REDIRECT_WB;
        out->btic_flush = 1;
      }
      return;
    }
    case CLASS_FENCE:
      return;
    case CLASS_FENCE_I:
      out->redirect = REDIRECT_WB;
      out->btic_flush = 1;
      return;
    case CLASS_SYSTEM:
      if (w == 0x00000073) {
        raise_trap(out, m->priv == PRIV_U ? CAUSE_ECALL_U : CAUSE_ECALL_M, 0);
      } else if (w == 0x00100073) {
        raise_trap(out, CAUSE_BREAKPOINT, pc);
      } else if (w == 0x30200073) {
        if (m->priv == PRIV_U) {
          raise_trap(out, CAUSE_ILLEGAL, in->bits);
          return;
        }
        uint32_t mpp = (m->mstatus & MSTATUS_MPP) >> MSTATUS_MPP_SHIFT;
        out->mret = 1;
        out->mret_enabled = (m->mstatus & MSTATUS_MPIE) || mpp == PRIV_U;
        uint32_t next = m->mstatus & ~(MSTATUS_MIE | MSTATUS_MPIE | MSTATUS_MPP);
        if (m->mstatus & MSTATUS_MPIE) next |= MSTATUS_MIE;
        next |= MSTATUS_MPIE;
        if (mpp == PRIV_U) next &= ~MSTATUS_MPRV;
        m->mstatus = next;
        m->priv = mpp;
        if (m->mstack & MSTACK_PFRAME) m->mstack |= MSTACK_FRAME;
        out->next_pc = m->mepc;
        out->redirect = REDIRECT_WB;
      } else if (m->priv == PRIV_U) { /* wfi */
        raise_trap(out, CAUSE_ILLEGAL, in->bits);
      } else if (m->irq_present) {
        out->redirect = REDIRECT_WB;
      }
      return;
    case CLASS_CSR: {
      uint32_t csr = bits(w, 31, 20);
      int zimm = bits(w, 19, 15);
      int op = f3 & 3;
      int write = op == 1 || zimm != 0;
      uint32_t operand = (f3 & 4) ? (uint32_t)zimm : a;
      if (!csr_legal(csr, write)) {
        raise_trap(out, CAUSE_ILLEGAL, in->bits);
        return;
      }
      int unknown, taint;
      uint32_t old = csr_read(csr, wb, &unknown, &taint);
      if (write) {
        uint32_t value = op == 1 ? operand : op == 2 ? old | operand : old & ~operand;
        csr_write(csr, value, wb, &out->counted_minstret);
        if (csr_refetches(csr)) out->redirect = REDIRECT_WB;
      }
      out->rd_value = old;
      out->rd_we = in->writes_rd;
      out->rd_unknown = unknown;
      out->rd_taint = taint || unknown;
      return;
    }
    default:
      return;
  }
}

static void stack_return_commit(outcome_t *out);

static int is_wfi(const insn_t *in) { return in->cls == CLASS_SYSTEM && in->expanded == WFI_BITS; }
static int is_mret(const insn_t *in) { return in->cls == CLASS_SYSTEM && in->expanded == MRET_BITS; }

/* The hart's side of the chain condition for an mret in WB: it would return
   with interrupts enabled and mie.MEIE is set. With EN set, an mret without
   a frame never chains, since the handler would run without one. */
static int mret_may_chain(void) {
  uint32_t mpp = (m->mstatus & MSTATUS_MPP) >> MSTATUS_MPP_SHIFT;
  if ((m->mstack & MSTACK_EN) && !(m->mstack & MSTACK_FRAME)) return 0;
  return ((m->mstatus & MSTATUS_MPIE) || mpp == PRIV_U) && (m->mie & MIE_MEIE);
}

/* WB holds an mret or a write to a controller CSR: the take is decided from
   the stage registers, before the CSR file's legality check */
static int blocks_take(const insn_t *in) {
  if (is_mret(in)) return 1;
  if (in->cls != CLASS_CSR) return 0;
  uint32_t csr = bits(in->expanded, 31, 20);
  int write = bits(in->expanded, 13, 12) == 1 || bits(in->expanded, 19, 15) != 0;
  return irq_csr(csr) && write;
}

static void take_trap(outcome_t *out) {
  uint32_t status = m->mstatus & ~(MSTATUS_MIE | MSTATUS_MPIE | MSTATUS_MPP);
  if (m->mstatus & MSTATUS_MIE) status |= MSTATUS_MPIE;
  status |= m->priv << MSTATUS_MPP_SHIFT;
  m->mstatus = status;
  m->mepc = m->pc & ~1u;
  m->mcause = out->cause;
  m->mtval = out->tval;
  m->priv = PRIV_M;
  m->mstack = mstack_after_trap(m->mstack);
  out->next_pc = m->mtvec & ~3u;
  out->redirect = REDIRECT_WB;

  /* The controller saves its current level, as MIE goes to MPIE */
  if (m->irq_present) {
    m->irq_next.saved = m->irq_now.level;
    irq_mark_event();
  }
}

/* ------------------------------------------------------------------------ */
/* Debug                                                                    */
/* ------------------------------------------------------------------------ */

static int is_ebreak(const insn_t *in) { return in->cls == CLASS_SYSTEM && in->expanded == EBREAK_BITS; }

/* Cause of a debug-mode entry that the instruction itself makes at WB, 0
   for none */
static uint32_t debug_entry_cause(const insn_t *in) {
  if (in->cls == CLASS_TRIGGER && in->trigger_debug) return DEBUG_CAUSE_TRIGGER;
  if (!is_ebreak(in)) return 0;
  if (m->priv == PRIV_M && (m->dcsr & DCSR_EBREAKM)) return DEBUG_CAUSE_EBREAK;
  if (m->priv == PRIV_U && (m->dcsr & DCSR_EBREAKU)) return DEBUG_CAUSE_EBREAK;
  return 0;
}

/* First cycle at or after n that is not a slot */
static int64_t unfrozen_from(int64_t n) {
  while (m->slot_phase_known && is_slot(n)) n++;
  return n;
}

/* Cycle in which the pending halt request is taken, -1 for none. It is
   registered, and an interrupt entry holds it back until the handler has
   issued. An mret in WB moves it on when it meets one. */
static int slave_refetch_cycle(int64_t n);

/* A strict-mode slot that the model has not placed yet freezes the hart as
   well, so a halt skips it as it skips the refetch cycle after a write */
static int64_t halt_free_from(int64_t n) {
  for (;;) {
    n = unfrozen_from(n);
    if (n != slave_slot() && !slave_refetch_cycle(n)) return n;
    n++;
  }
}

static int64_t halt_take_cycle(void) {
  if (m->halt_from_reset) return halt_free_from(0);
  if (m->halt_request < 0) return -1;
  int64_t n = m->halt_request + 1;
  if (n <= m->debug_hold_until) n = m->debug_hold_until + 1;
  return halt_free_from(n);
}

/* Debug-mode entry in real cycle n. m->pc is the next instruction in program
   order that did not commit. */
static void debug_enter(int64_t n, uint32_t cause) {
  int64_t hart = hart_at(n);
  ecc_wrong_path(m->pc, WRONG_PATH_INSNS);
  m->fill_pending = 0;
  m->refetch_after_partner = 0;
  m->halted = 1;
  m->dpc = m->pc & ~1u;
  m->dcsr = (m->dcsr & ~(DCSR_CAUSE | DCSR_PRV)) | cause << DCSR_CAUSE_SHIFT | m->priv;
  m->priv = PRIV_M;
  m->stepping = 0;
  m->step_left = 0;
  m->halt_request = -1;
  m->halt_from_reset = 0;
  m->decided = n;

  /* Everything younger is flushed: its freezes, a running divide */
  for (int i = 0; i < FREEZE_RING; i++)
    if (m->freeze_cycle[i] > hart) m->freeze_cycle[i] = -1;
  m->div_block_until = -1;
  if (m->irq_checked < n) m->irq_checked = n;
}

/* The step result for a debug-mode entry */
static int report_halt(unsigned *cycle, unsigned *pc, unsigned *instr, int *rd_we, int *rd,
                       unsigned *rd_wdata, int *mem_we, unsigned *mem_addr, int *mem_strb,
                       unsigned *mem_wdata, int *trap, unsigned *cause, unsigned *tval) {
  *cycle = (unsigned)m->decided;
  *pc = m->dpc;
  *instr = 0;
  *rd_we = *rd = *mem_we = *mem_strb = *trap = 0;
  *rd_wdata = *mem_addr = *mem_wdata = *tval = 0;
  *cause = (m->dcsr & DCSR_CAUSE) >> DCSR_CAUSE_SHIFT;
  m->last_rd_unknown = m->last_taint = m->last_diverge = 0;
  return AMS_MODEL_HALTED;
}

/* ------------------------------------------------------------------------ */
/* DPI interface                                                            */
/* ------------------------------------------------------------------------ */

static void bus_record(const bus_access_t *access, int64_t cycle, int64_t response) {
  if (m->bus_count == BUS_QUEUE) {
    model_error("more than %d bus accesses not taken by the testbench; the oldest is dropped",
                BUS_QUEUE);
    m->bus_head = (m->bus_head + 1) % BUS_QUEUE;
    m->bus_count--;
  }
  bus_access_t *entry = &m->bus_queue[(m->bus_head + m->bus_count) % BUS_QUEUE];
  *entry = *access;
  entry->cycle = cycle;
  entry->response = response;
  m->bus_count++;
}

void ams_model_set_bus(int latency, unsigned mem_base, unsigned mem_last, unsigned slverr_base,
                       unsigned slverr_last, unsigned decerr_base, unsigned decerr_last) {
  if (!m || !m->inited || m->steps) {
    model_error("set_bus must come after init and before the first step");
    return;
  }
  if (latency < 1) {
    model_error("set_bus: a response comes one cycle after the address at the earliest");
    return;
  }
  m->bus_present = 1;
  m->bus_latency = latency;
  m->bus_mem_base = mem_base;
  m->bus_mem_last = mem_last;
  m->bus_slverr_base = slverr_base;
  m->bus_slverr_last = slverr_last;
  m->bus_decerr_base = decerr_base;
  m->bus_decerr_last = decerr_last;
}

void ams_model_bus_write(unsigned addr, unsigned word) {
  if (!m || !m->inited) {
    model_error("bus_write called before a successful init");
    return;
  }
  if ((addr & 3) || !in_periph(addr)) {
    model_error("bus_write: 0x%08x is not an aligned peripheral address", addr);
    return;
  }
  bus_set_word(addr, word, 0xFFFFFFFFu);
}

int ams_model_bus_next(int *write, unsigned *addr, int *size, int *prot, int *strb,
                       unsigned *wdata, int *resp, unsigned *cycle, unsigned *response) {
  if (!m || !m->bus_count) return 0;
  const bus_access_t *entry = &m->bus_queue[m->bus_head];
  *write = entry->write;
  *addr = entry->addr;
  *size = entry->size;
  *prot = entry->prot;
  *strb = entry->strb;
  *wdata = entry->wdata;
  *resp = entry->resp;
  *cycle = (unsigned)entry->cycle;
  *response = (unsigned)entry->response;
  m->bus_head = (m->bus_head + 1) % BUS_QUEUE;
  m->bus_count--;
  return 1;
}

int ams_model_ecc_pulse_next(unsigned *cycle) {
  if (!m || !m->ecc_pulse_count) return 0;
  *cycle = (unsigned)m->ecc_pulse[m->ecc_pulse_head];
  m->ecc_pulse_head = (m->ecc_pulse_head + 1) % ECC_PULSE_QUEUE;
  m->ecc_pulse_count--;
  return 1;
}

int ams_model_init(const char *hex_path, unsigned boot_addr, unsigned hart_id) {
  if (!m) m = (model_t *)malloc(sizeof(*m));
  if (!m) return -1;
  memset(m, 0, sizeof(*m));
  if (load_hex(hex_path)) return -1;
  m->pc = boot_addr;
  m->hart_id = hart_id;
  m->priv = PRIV_M;
  m->mstatus = MSTATUS_MPP;
  m->mcycle_at = 0;
  for (int i = 0; i < FREEZE_RING; i++) m->freeze_cycle[i] = -1;
  for (int i = 0; i < 32; i++) m->ready[i] = 0;
  m->prev_issue = -1;
  m->prev_valid = 0;
  m->last_store_issue = -10;
  m->div_block_until = -1;
  m->frm_write_issue = -10;
  m->new_stream = 1;
  m->stream_anchor = -1;
  m->stream_k = K_HART_START;
  m->irq_cycle = -1;
  m->irq_checked = -1;
  m->irq_block = -1;
  m->enable_cycle = -1;
  m->irq_forced = -1;
  m->bus_latency = BUS_DEFAULT_LATENCY;
  m->bus_mem_base = m->bus_slverr_base = m->bus_decerr_base = 1;
  for (int i = 0; i < IRQ_HISTORY; i++) m->irq_history[i].cycle = -100;
  m->dcsr = PRIV_M;
  m->halt_request = -1;
  m->debug_hold_until = -1;
  m->decided = -1;
  m->frame_mem_wait = -10;
  m->hold_from = -1;
  m->block = -1;
  m->inited = 1;
  ecc_reset();
  return 0;
}

void ams_model_irq_present(int on) {
  if (!m || !m->inited || m->steps) {
    model_error("irq_present must come after init and before the first step");
    return;
  }
  m->irq_present = on != 0;
}

void ams_model_irq_event(unsigned cycle0, int source, int level) {
  if (!m || !m->inited) {
    model_error("irq_event called before a successful init");
    return;
  }
  if (source < 0 || source >= NUM_IRQ || m->irq_events >= IRQ_EVENT_MAX) {
    model_error("irq_event: source %d out of range or too many events", source);
    return;
  }
  if ((int64_t)cycle0 <= m->irq_cycle) {
    model_error("irq_event: cycle %u already lies behind the model (cycle %lld)", cycle0,
                (long long)m->irq_cycle);
    return;
  }
  /* Kept in cycle order, and in call order within a cycle */
  int at = m->irq_events;
  while (at > m->irq_next_event && m->irq_event[at - 1].cycle0 > (int64_t)cycle0) {
    m->irq_event[at] = m->irq_event[at - 1];
    at--;
  }
  m->irq_event[at].cycle0 = cycle0;
  m->irq_event[at].source = source;
  m->irq_event[at].level = level != 0;
  m->irq_events++;
  m->irq_present = 1;
}

void ams_model_set_slot_phase(unsigned count_at_cycle0, int slot_mode_from_reset) {
  if (!m || !m->inited || m->steps) {
    model_error("set_slot_phase must come after init and before the first step");
    return;
  }
  m->slot_phase_known = 1;
  m->slot_count_at_cycle0 = count_at_cycle0 & (SLOT_PERIOD - 1);
  m->segments = 0;
  m->mtcmarb = slot_mode_from_reset != 0;
  segment_start(0, 0, (int)m->mtcmarb);
}

void ams_model_slave_write_partial(unsigned due, unsigned addr, unsigned low, unsigned high,
                                   int strb, int after_previous) {
  if (!m || !m->inited || m->steps) {
    model_error("slave_write must come after init and before the first step");
    return;
  }
  if (!in_itcm(addr) || (addr & (TCM_WORD_BYTES - 1)) || m->slave_writes >= SLAVE_WRITE_MAX ||
      (after_previous && m->slave_writes == 0)) {
    model_error("slave_write: %08x is no ITCM word, or too many writes", addr);
    return;
  }
  int beat = m->slave_writes ? m->slave_write[m->slave_writes - 1].beat + 1 : 0;
  int partial = (strb & 0xFF) != 0xFF;
  if (partial && m->slave_writes + 1 >= SLAVE_WRITE_MAX) {
    model_error("slave_write: too many writes");
    return;
  }
  for (int step = partial ? 0 : 1; step < 2; step++) {
    slave_write_t *write = &m->slave_write[m->slave_writes++];
    memset(write, 0, sizeof(*write));
    write->due = due;
    write->addr = addr;
    write->data = (uint64_t)high << 32 | low;
    write->after_previous = step == 1 && partial ? 1 : after_previous != 0;
    write->slot = -1;
    write->read = step == 0;
    write->strb = (uint8_t)strb;
    write->beat = beat;
  }
}

void ams_model_slave_write(unsigned due, unsigned addr, unsigned low, unsigned high,
                           int after_previous) {
  ams_model_slave_write_partial(due, addr, low, high, 0xFF, after_previous);
}

int ams_model_slave_write_slot(int index) {
  if (!m) return -1;
  for (int i = 0; i < m->slave_next; i++)
    if (m->slave_write[i].beat == index && !m->slave_write[i].read && !m->slave_write[i].cancelled)
      return (int)m->slave_write[i].slot;
  return -1;
}

int ams_model_image_word(unsigned addr, unsigned *word) {
  *word = 0;
  if (!m || (addr & 3)) return 0;
  int any = 0;
  for (int i = 0; i < 4; i++) {
    uint32_t a = addr + i;
    if (in_itcm(a) && m->itcm_loaded[a - ITCM_BASE]) {
      *word |= (uint32_t)m->itcm_image[a - ITCM_BASE] << (8 * i);
      any = 1;
    } else if (in_dtcm(a) && m->dtcm_loaded[a - DTCM_BASE]) {
      *word |= (uint32_t)m->dtcm_image[a - DTCM_BASE] << (8 * i);
      any = 1;
    }
  }
  return any;
}

void ams_model_set_uncorrectable(unsigned addr, int on) {
  if (!m) return;
  if (in_itcm(addr)) m->itcm_bad[(addr - ITCM_BASE) / TCM_WORD_BYTES] = on != 0;
  else if (in_dtcm(addr)) m->dtcm_bad[(addr - DTCM_BASE) / TCM_WORD_BYTES] = on != 0;
  else model_error("set_uncorrectable: 0x%08x is not a TCM address", addr);
}

void ams_model_last_flags(int *rd_unknown, int *iss_taint, int *iss_diverge) {
  *rd_unknown = m ? m->last_rd_unknown : 0;
  *iss_taint = m ? m->last_taint : 0;
  *iss_diverge = m ? m->last_diverge : 0;
}

int ams_model_rd_unknown(void) { return m ? m->last_rd_unknown : 0; }

void ams_model_debug_halt_request(unsigned cycle) {
  if (!m || !m->inited) {
    model_error("debug_halt_request called before a successful init");
    return;
  }
  if ((int64_t)cycle + 1 <= m->decided) {
    model_error("debug_halt_request: a request in cycle %u comes after the model decided "
                "cycle %lld", cycle, (long long)m->decided);
    return;
  }
  m->halt_request = cycle;
}

/* The registered request samples the line from the first edge after the
   hart's reset release, and the halt is taken once the back end runs, so the
   hart halts in cycle 0 with the boot address in dpc */
void ams_model_debug_halt_from_reset(void) {
  if (!m || !m->inited || m->steps || m->decided >= 0) {
    model_error("debug_halt_from_reset must come after init and before the first step");
    return;
  }
  m->halt_from_reset = 1;
}

int ams_model_debug_resume(unsigned cycle) {
  if (!m || !m->halted) {
    model_error("debug_resume: the hart is not halted");
    return -1;
  }
  if ((int64_t)cycle < m->decided) {
    model_error("debug_resume: request in cycle %u, before the halt in %lld", cycle,
                (long long)m->decided);
    return -1;
  }

  /* A slave write's refetch cycle holds the resume back as it does a halt.
     Writes up to the resume cycle land while the hart is still halted. */
  int64_t r = (int64_t)cycle + 1;
  for (;;) {
    slave_writes_before(r + 1);
    if (unfrozen_from(r) == r && !slave_refetch_cycle(r)) break;
    r++;
  }

  /* The restart at dpc is a WB redirect anchored in the resume cycle */
  int64_t hart = hart_at(r);
  m->halted = 0;
  m->priv = m->dcsr & DCSR_PRV;
  m->pc = m->dpc;
  m->stepping = (m->dcsr & DCSR_STEP) != 0;
  m->step_left = 0;
  m->prev_valid = 1;
  m->prev_issue = hart;
  m->prev_pairable = 0;
  m->slot_b = 0;
  m->new_stream = 1;
  m->stream_anchor = hart;
  m->stream_k = K_WB_REDIRECT;
  m->div_block_until = -1;
  m->decided = r;
  if (m->irq_checked < r) m->irq_checked = r;
  return (int)r;
}

void ams_model_core_reset_block(unsigned cycle) {
  if (!m || !m->inited || m->steps || m->decided >= 0) {
    model_error("core_reset_block must come after init and before the first step");
    return;
  }
  m->block = cycle;
  if (m->slot_phase_known) {
    m->segments = 0;
    segment_start(0, 0, (int)m->mtcmarb);
  }
}

int ams_model_slot_cycle(unsigned cycle) {
  if (!m || !m->slot_phase_known) return 0;
  if (m->halted) slave_writes_before((int64_t)cycle + 1);
  return is_slot((int64_t)cycle);
}

int ams_model_debug_access(unsigned cycle, int write, unsigned regno, unsigned wdata,
                           unsigned *rdata, int *unknown) {
  *rdata = 0;
  *unknown = 0;
  if (!m || !m->halted) return 1;

  /* General-purpose registers */
  if (regno >= 0x1000 && regno <= 0x101F) {
    int index = (int)(regno - 0x1000);
    *rdata = index ? m->x[index] : 0;
    if (write && index) {
      m->x[index] = wdata;
      m->x_taint[index] = 0;
    }
    return 0;
  }
  if (regno > 0xFFF) return 1;

  /* CSRs under the CSR file's rules in M-mode; a write is a csrrw */
  if (!csr_legal(regno, write)) return 1;
  if (m->irq_present) irq_advance((int64_t)cycle);
  int taint;
  *rdata = csr_read(regno, (int64_t)cycle, unknown, &taint);
  if (write) {
    int counted = 0;
    m->wb_hart = hart_at((int64_t)cycle);
    csr_write(regno, wdata, (int64_t)cycle, &counted);
  }
  return 0;
}

unsigned ams_model_reg(int index) { return (m && index > 0 && index < 32) ? m->x[index] : 0; }

int ams_model_step(unsigned *cycle, unsigned *pc, unsigned *instr,
                   int *rd_we, int *rd, unsigned *rd_wdata,
                   int *mem_we, unsigned *mem_addr, int *mem_strb, unsigned *mem_wdata,
                   int *trap, unsigned *cause, unsigned *tval) {
  if (!m || !m->inited) {
    model_error("step called before a successful init");
    return -1;
  }
  if (m->finished) {
    model_error("step called after the end of the program");
    return -2;
  }

  if (m->halted) {
    model_error("step called while the hart is halted");
    return -4;
  }
  if (m->slave_writes && !m->slot_phase_known) {
    model_error("slave writes into ITCM need the slot counter's phase");
    return -5;
  }

  insn_t in;
  int64_t issue, wb, wb_first, wb_real;
  int stalled, counter_inhibit, slave_deferred = 0;
  int stacked_return = 0;
  uint32_t mstack_before = 0;
  outcome_t out;
  for (;;) {
    /* A single step halts in the cycle after its instruction left WB, unless
       a halt request is taken in that cycle */
    if (m->stepping && m->step_left) {
      int64_t n = halt_free_from(m->step_wb + 1);
      int64_t request = halt_take_cycle();
      /* A stepped transfer's target never issues before the halt */
      btic_fill_end(n, hart_at(n));
      debug_enter(n, request == n ? DEBUG_CAUSE_HALT : DEBUG_CAUSE_STEP);
      return report_halt(cycle, pc, instr, rd_we, rd, rd_wdata, mem_we, mem_addr, mem_strb,
                         mem_wdata, trap, cause, tval);
    }

    /* Fetch, decode and place in an issue cycle */
    ecc_fetch_reach(m->pc);
    fetch_decode(m->pc, &in);
    int slot_b_before = m->slot_b;
    issue = schedule(&in);
    wb = issue + (is_long(&in) ? DIV_WB_OFFSET : WB_OFFSET);

    /* The real cycles in which the instruction sits in WB, the cycles
       before the last one being slots. An older partner may already have
       found that its younger partner stalls this WB cycle on the bus. */
    stalled = m->stall_valid && m->stall_hart == wb;
    wb_first = stalled ? m->stall_start : real_cycle(wb - 1) + 1;
    wb_real = real_cycle(wb);

    /* A halt request wins over interrupts in its cycle, and a step runs with
       interrupts disabled */
    int64_t halt_at = halt_take_cycle();
    int64_t irq_last = wb_first - 1;
    if (halt_at >= 0 && halt_at - 1 < irq_last) irq_last = halt_at - 1;

    /* A slave write into ITCM in a slot before this instruction reaches WB
       flushes it, unless an interrupt taken up to that slot comes first */
    int source;
    int64_t taken;
    int64_t slave_at = slave_slot();
    if (slave_at >= 0 && halt_at >= 0 && halt_at <= slave_at) slave_at = -1;
    if (slave_at >= 0 && slave_at < wb_first) {
      taken = m->stepping ? -1 : irq_scan(slave_at, &source);
      m->slot_b = slot_b_before;
      if (taken >= 0) {
        btic_fill_end(taken, issue);
        irq_enter(taken, source, 0);
      } else if (slave_next_is_read()) {
        slave_write_apply(slave_at, 1);
      } else {
        btic_fill_end(slave_at, issue);
        slave_refetch(slave_at);
      }
      continue;
    }

    /* An interrupt taken before this instruction reaches WB flushes it */
    taken = m->stepping ? -1 : irq_scan(irq_last, &source);
    if (taken >= 0) {
      m->slot_b = slot_b_before;
      btic_fill_end(taken, issue);
      irq_enter(taken, source, 0);
      continue;
    }

    /* A halt before it reaches WB flushes it as well */
    if (halt_at >= 0 && halt_at < wb_first) {
      m->slot_b = slot_b_before;
      btic_fill_end(halt_at, issue);
      debug_enter(halt_at, DEBUG_CAUSE_HALT);
      return report_halt(cycle, pc, instr, rd_we, rd, rd_wdata, mem_we, mem_addr, mem_strb,
                         mem_wdata, trap, cause, tval);
    }

    /* A peripheral access holds WB until its response, and a take due
       meanwhile happens in the response cycle */
    uint32_t bus_addr;
    if (!stalled && bus_access_of(&in, &bus_addr)) {
      bus_stall(wb, wb_first);
      stalled = 1;
      wb_first = m->stall_start;
      wb_real = real_cycle(wb);

      /* A halt due in the wait comes in the commit cycle, where it wins
         over the access's own fault and over an interrupt */
      halt_at = halt_take_cycle();
    }

    /* Otherwise a take or chain while it waits in WB holds off the slot, so
       it commits in that cycle. No interrupt is taken during a single step. */
    int take_now = 0;
    slave_deferred = 0;
    if (stalled) {
      take_now = m->stepping || halt_at == wb_real
                     ? 0
                     : irq_take_window(wb_first, wb_real, &source);
      if (m->irq_present) irq_advance(wb_real);

      /* A slave write while a peripheral access sits in WB does not flush
         it: the access commits and the refetch leaves from its WB cycle. A
         strict-mode slot in the commit cycle itself moves the commit on,
         unless a take there holds it. */
      while (slave_at >= 0 && slave_at < wb_real) {
        if (!m->slave_write[m->slave_next].read) slave_deferred = 1;
        slave_write_apply(slave_at, 0);
        slave_at = slave_slot();
      }
    } else if (m->irq_present && !m->stepping) {
      int64_t from = wb_first > m->irq_checked + 1 ? wb_first : m->irq_checked + 1;
      int wfi = is_wfi(&in) && m->priv == PRIV_M;
      if (wfi) {
        /* A halt while the wfi waits lets it commit (a model choice) */
        wb_real = irq_wfi_commit(wb_first, halt_at);
        if (wb_real < 0) {
          model_error("wfi at %08x waits for ever: no interrupt source can wake it", m->pc);
          return -3;
        }
        wb = hart_at(wb_real);
      }

      /* Bound the take by the wfi's real commit, not its first WB cycle, so
         that a take ending the wait holds a write slot in that cycle */
      int64_t take_last = wb_real;
      if (slave_at >= 0 && slave_at < take_last) take_last = slave_at;
      if (halt_at >= 0 && halt_at - 1 < take_last) take_last = halt_at - 1;
      if (wfi) {
        take_now = wb_real <= take_last && irq_take_at(wb_real, &source);
      } else if (is_mret(&in) && m->priv == PRIV_M) {
        int enabled = mret_may_chain();
        for (int64_t n = wb_first; enabled && n < wb_real && n <= take_last; n++) {
          if (irq_offered(n, 1, &source)) {
            wb_real = n;
            take_now = n == slave_at;
            break;
          }
        }
        /* A chain in the commit cycle holds a slot there too */
        if (wb_real == slave_at && enabled && irq_offered(wb_real, 1, &source)) take_now = 1;
      } else if (!(m->priv == PRIV_M && blocks_take(&in))) {
        for (int64_t n = from; n <= take_last; n++) {
          if (irq_take_at(n, &source)) {
            wb_real = n;
            take_now = 1;
            break;
          }
        }
      }
      irq_advance(wb_real);
    }

    /* An mret with a frame that does not chain in its first WB cycle reads
       the frame, and holds off the slots from that cycle on, a slot cycle
       included */
    stacked_return = is_mret(&in) && m->priv == PRIV_M && (m->mstack & MSTACK_FRAME) &&
                     !(m->irq_present && !m->stepping && mret_may_chain() &&
                       irq_offered(wb_first, 1, &source));

    /* A slave write in a slot while the instruction waits in WB, or a
       strict-mode slot in its commit cycle, flushes it unless a take in
       that cycle holds the slot or a younger partner goes out on the bus */
    if (!stalled && slave_at >= wb_first && partner_goes_out(&in, issue)) slave_at = -1;
    if (!stalled && slave_at >= 0 && !(stacked_return && slave_at >= wb_first) &&
        (slave_at < wb_real ||
         (slave_at == wb_real && (!take_now || blocked(slave_at)) && !stacked_return &&
          !m->slave_write[m->slave_next].frozen && !slot_mode_at(slave_at)))) {
      /* A take in the first unfrozen cycle after the slot wins over the
         refetch. WB then commits in that cycle, while the write and the
         flush stay, so the fill of an older miss is not undone. */
      int64_t after = unfrozen_from(slave_at + 1);
      if (!slave_next_is_read() && m->irq_present && !m->stepping &&
          !(m->priv == PRIV_M && blocks_take(&in)) && irq_take_at(after, &source)) {
        slave_write_apply(slave_at, 1);
        m->fill_pending = 0;
        wb_real = after;
        wb = hart_at(wb_real);
        take_now = 1;
      } else {
        m->slot_b = slot_b_before;
        if (slave_next_is_read()) {
          slave_write_apply(slave_at, 1);
        } else {
          slave_refetch(slave_at);
          /* A dropped mret or controller write still keeps a take out of
             that cycle */
          if (m->priv == PRIV_M && blocks_take(&in)) m->irq_block = after;
        }
        continue;
      }
    }

    /* ebreak into debug mode and a comparator with the debug action enter
       at WB without committing, and their cause goes ahead of a halt request */
    uint32_t entry_cause = debug_entry_cause(&in);
    if (entry_cause) {
      m->slot_b = slot_b_before;
      debug_enter(wb_real, entry_cause);
      return report_halt(cycle, pc, instr, rd_we, rd, rd_wdata, mem_we, mem_addr, mem_strb,
                         mem_wdata, trap, cause, tval);
    }

    /* A stacked mret holds WB until it commits, chains or faults, and a
       halt waits for the end of it. Its cycles in WB are one hart cycle. */
    if (stacked_return) {
      int64_t first = wb_first;
      int chain_enabled = m->irq_present && !m->stepping && mret_may_chain();
      wb_real = stack_return(first, chain_enabled, &source);
      if (m->debug_hold_until < wb_real) m->debug_hold_until = wb_real;
      if (frame_return.kind == RETURN_CHAIN) {
        segment_start(wb, wb_real, 0);
        m->hold_from = first;
      } else {
        /* A block in the last WB cycle takes an owed slot there */
        slot_hold_window(wb, wb_real, first, wb_real, wb + 1);
        wb_real = real_cycle(wb);
      }
      if (m->irq_present) irq_advance(wb_real);
    }

    /* A halt in this instruction's WB cycle lets it commit, unless it carries
       an exception, which then neither commits nor traps. An mret holds the
       halt off by a cycle. */
    int halt_now = halt_at >= 0 && halt_at == wb_real;
    if (halt_now && is_mret(&in) && m->priv == PRIV_M) {
      m->debug_hold_until = wb_real;
      halt_now = 0;
    }
    if (m->enable_cycle != wb_real) {
      m->enable_cycle = wb_real;
      m->enable_at_start = hart_irq_enabled();
    }

    /* Execute in WB order. An interrupt taken in this WB cycle lets the
       instruction commit unless it carries an exception, so only then is
       it tried on a copy of the model. */
    if (take_now || halt_now) {
      if (!m_backup) m_backup = (model_t *)malloc(sizeof(*m));
      if (!m_backup) return -1;
      memcpy(m_backup, m, sizeof(*m));
    }
    counter_inhibit = m->mcountinhibit;
    /* A CSR write that starts a slot-mode segment needs this WB cycle */
    m->wb_hart = wb;
    mstack_before = m->mstack;
    if (stacked_return && frame_return.kind == RETURN_FAULT) {
      memset(&out, 0, sizeof(out));
      out.next_pc = m->pc + (uint32_t)in.length;
      raise_trap(&out, CAUSE_LOAD_ACCESS, frame_return.tval);
      out.ecc_fault = frame_return.ecc;
    } else {
      execute(&in, wb_real, &out);
      if (stacked_return && frame_return.kind == RETURN_COMMIT) stack_return_commit(&out);
    }
    if (halt_now && out.trap) {
      memcpy(m, m_backup, sizeof(*m));
      if (out.bus) bus_record(&out.bus_access, wb_first, wb_first + m->bus_latency);
      m->slot_b = slot_b_before;
      debug_enter(wb_real, DEBUG_CAUSE_HALT);
      return report_halt(cycle, pc, instr, rd_we, rd, rd_wdata, mem_we, mem_addr, mem_strb,
                         mem_wdata, trap, cause, tval);
    }
    if (take_now && out.trap) {
      /* The access that lost to the interrupt was on the bus all the same */
      memcpy(m, m_backup, sizeof(*m));
      if (out.bus) bus_record(&out.bus_access, wb_first, wb_first + m->bus_latency);
      m->slot_b = slot_b_before;
      irq_enter(wb_real, source, 0);
      continue;
    }
    break;
  }
  m->decided = wb_real;
  m->fill_pending = 0;
  if (m->stepping) {
    m->step_left = 1;
    m->step_wb = wb_real;
  }
  m->steps++;
  m->wb_hart = wb;
  if (out.bus) bus_record(&out.bus_access, wb_first, wb_first + m->bus_latency);
  if (out.trap) {
    out.rd_we = 0;
    out.mem_we = 0;
    take_trap(&out);
    if (out.ecc_fault) ecc_pulse_record(wb_real + 1);
    if (m->irq_checked < wb_real) m->irq_checked = wb_real;
  }
  if (m->irq_checked < wb_real - 1) m->irq_checked = wb_real - 1;
  if (m->irq_present && blocks_take(&in)) m->irq_block = wb_real;

  /* Results */
  *cycle = (unsigned)wb_real;
  *pc = m->pc;
  *instr = in.bits;
  *rd_we = out.rd_we;
  *rd = out.rd_we ? in.rd : 0;
  *rd_wdata = out.rd_we ? out.rd_value : 0;
  *mem_we = out.mem_we;
  *mem_addr = out.mem_we ? out.mem_addr : 0;
  *mem_strb = out.mem_we ? out.mem_strb : 0;
  *mem_wdata = out.mem_we ? out.mem_data : 0;
  *trap = out.trap;
  *cause = out.trap ? out.cause : 0;
  *tval = out.trap ? out.tval : 0;
  m->last_rd_unknown = out.rd_we && out.rd_unknown;
  m->last_taint = out.rd_we && out.rd_taint;
  m->last_diverge = out.diverge;

  if (out.rd_we) {
    m->x[in.rd] = out.rd_value;
    m->x_taint[in.rd] = (uint8_t)out.rd_taint;
  }

  /* BTIC in program order */
  int btic_hit = 0;
  if (out.btic_flush) btic_flush();
  if (!out.trap && out.btic_lookup) btic_hit = btic_access(out.next_pc);

  /* A transfer paired behind a peripheral access that waited through a
     slave write commits after that write's flush, and its target issues
     only after the refetch, so its miss leaves the table as it was */
  if (slave_deferred || m->refetch_after_partner) btic_fill_drop();

  /* Counters: events of this WB cycle are seen from the next one on */
  if (!out.trap) {
    if (out.counted_minstret && !((counter_inhibit >> 2) & 1)) m->minstret++;
    if (out.btic_lookup && !btic_hit && !((counter_inhibit >> 3) & 1)) m->hpm[0]++;
    if (out.event_ex_redirect && !((counter_inhibit >> 4) & 1)) m->hpm[1]++;
  }

  /* Scoreboard, frozen cycles and the store rule */
  if (!out.trap && in.writes_rd) {
    int latency = LAT_ALU;
    if (in.cls == CLASS_LOAD) latency = LAT_LOAD;
    if (in.cls == CLASS_MUL) latency = LAT_MUL;
    if (in.cls == CLASS_CSR) latency = LAT_CSR;
    if (is_long(&in)) latency = LAT_DIV;
    if (in.cls == CLASS_FP) latency = LAT_FP;
    m->ready[in.rd] = issue + 1 + latency;
  }
  if (out.itcm_access) {
    freeze(issue + 2);
    if (out.itcm_access == 2) freeze(issue + 3);
  }
  if (in.cls == CLASS_STORE) m->last_store_issue = issue;
  if (is_long(&in)) m->div_block_until = issue + LAT_DIV;
  if (!out.trap && in.cls == CLASS_CSR) {
    uint32_t csr = bits(in.expanded, 31, 20);
    int write = bits(in.expanded, 13, 12) == 1 || bits(in.expanded, 19, 15) != 0;
    if (write && (csr == CSR_FRM || csr == CSR_FCSR)) m->frm_write_issue = issue;
  }

  /* Pairing state for the next instruction */
  m->prev_valid = 1;
  m->prev_issue = issue;
  m->prev_pairable = !m->slot_b && !issues_alone(&in) && !ends_group(&in) && !out.trap &&
                     out.redirect == REDIRECT_NONE;
  m->prev_rd = in.writes_rd ? in.rd : 0;
  m->prev_mem = is_mem(&in);
  m->prev_muldiv = is_muldiv(&in);
  m->prev_branch = is_transfer(&in);
  m->prev_fp = is_fp(&in);

  /* Release rule for a new stream */
  m->new_stream = out.redirect != REDIRECT_NONE;
  if (out.redirect == REDIRECT_TAKEN) {
    m->stream_anchor = issue;
    m->stream_k = btic_hit ? K_BTIC_HIT : K_BTIC_MISS;
  } else if (out.redirect == REDIRECT_EX) {
    m->stream_anchor = issue;
    m->stream_k = K_EX_REDIRECT;
  } else if (out.redirect == REDIRECT_WB) {
    m->stream_anchor = wb;
    m->stream_k = K_WB_REDIRECT;
  }

  /* The return fetch of a stacked mret starts at DW0, so the first
     returning instruction issues right after the commit */
  if (stacked_return && frame_return.kind == RETURN_COMMIT) {
    m->prev_issue = wb;
    m->stream_k = 0;
  }

  /* The refetch that waited for a peripheral access leaves after its
     younger partner, which commits with it. A divide partner is still in
     flight then, so it is abandoned and issued again after the refetch. */
  int refetch_now = slave_deferred || m->refetch_after_partner;
  m->refetch_after_partner = 0;
  if (slave_deferred && out.redirect == REDIRECT_NONE) {
    insn_t partner;
    fetch_decode(out.next_pc, &partner);
    if (pairs_with_previous(&partner) && !is_long(&partner)) {
      m->refetch_after_partner = 1;
      refetch_now = 0;
    }
  }
  if (refetch_now && out.redirect != REDIRECT_WB) {
    m->new_stream = 1;
    m->stream_anchor = wb;
    m->stream_k = K_WB_REDIRECT;
    m->prev_pairable = 0;
    for (int i = 0; i < FREEZE_RING; i++)
      if (m->freeze_cycle[i] > wb) m->freeze_cycle[i] = -1;
  }

  /* TCM words read, here and behind a redirect */
  if (out.tcm_addr) ecc_data_access(out.tcm_addr, out.mem_we, issue);
  if (out.trap || refetch_now || (out.redirect == REDIRECT_WB && !is_wfi(&in)))
    ecc_wrong_path(m->pc + (uint32_t)in.length, WRONG_PATH_INSNS);
  else if (out.redirect == REDIRECT_EX && in.cls == CLASS_BRANCH && !backward_branch(&in))
    ecc_wrong_path(m->pc + (uint32_t)in.length, 1);

  int end = !out.trap && out.mem_we && out.mem_addr == TOHOST_ADDR && out.mem_strb == 0xF;
  m->pc = out.next_pc;
  if (end) m->finished = 1;

  /* A younger partner that goes out on the bus holds this WB cycle too, so
     this instruction commits with it at the response */
  if (!end && !out.trap && !stalled && m->prev_pairable) {
    insn_t next;
    uint32_t next_addr;
    fetch_decode(m->pc, &next);
    if (pairs_with_previous(&next) && bus_access_of(&next, &next_addr)) {
      bus_stall(wb, wb_first);
      *cycle = (unsigned)real_cycle(wb);
    }
  }

  /* An mret restores the level or chains into the source offered now */
  if (m->irq_present && out.mret) {
    int source;
    m->irq_block = wb_real;
    if (!m->stepping && out.mret_enabled && (m->mie & MIE_MEIE) &&
        !(stacked_return && frame_return.kind == RETURN_COMMIT) &&
        !((mstack_before & MSTACK_EN) && !(mstack_before & MSTACK_FRAME)) &&
        irq_offered(wb_real, 1, &source)) {
      /* A chain leaves the frame bits alone */
      m->mstack = mstack_before;
      irq_enter(wb_real, source, 1);
    } else {
      if (stacked_return) stack_return_levels();
      else m->irq_next.level = m->irq_now.saved;
      irq_mark_event();
    }
  }
  return end;
}

#include "ams_model_ecc.inc"
#include "ams_model_stack.inc"
