#!/usr/bin/env python3
"""Random RV32IMC program, with Zfinx float instructions on request, for the model,
the testbench and QEMU."""

import argparse
import random

# s0 and s1 hold the DTCM and ITCM data bases, s10 jalr targets, s11 loop
# counts, t5 outer loop counts, ra calls, t5 and t6 the end macros. CSR reads land in the sink
# registers, which nothing reads, so counter values never steer the program.
POOL = [3, 4, 5, 6, 7, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25]
SINKS = [28, 29]
COMPRESSED_POOL = [r for r in POOL if 8 <= r <= 15]
DTCM_BYTES = 1024
ITCM_BYTES = 256
STACK_FRAME = 512

ALU_RR = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and"]
ALU_RI = ["addi", "slti", "sltiu", "xori", "ori", "andi"]
SHIFT_RI = ["slli", "srli", "srai"]
MUL = ["mul", "mulh", "mulhsu", "mulhu"]
DIV = ["div", "divu", "rem", "remu"]
BRANCH = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
LOADS = [("lb", 1), ("lbu", 1), ("lh", 2), ("lhu", 2), ("lw", 4)]
STORES = [("sb", 1), ("sh", 2), ("sw", 4)]
CSR_READS = ["mcycle", "minstret", "mscratch", "mhpmcounter3", "mhpmcounter4", "mhartid",
             "mcycleh", "misa"]
INTERESTING = [0, 1, -1, 0x7FFFFFFF, -0x80000000, 0x80000001, 0xFFFF, 2, -2]

# Float operands: zeros, infinities, quiet and signaling NaNs, subnormals, the
# extremes of the normal range, values at the edges of the int32 and uint32
# ranges and halfway cases for the conversions
FLOAT_SPECIAL = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000,
                 0x7FA00000, 0xFF800001, 0x00000001, 0x807FFFFF, 0x00400000, 0x00800000,
                 0x80800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000, 0xBF800000, 0x3F000000,
                 0x3FC00000, 0x40200000, 0xC0200000, 0x4F000000, 0xCF000000, 0x4EFFFFFF,
                 0x4F800000, 0x4F7FFFFF, 0xCF000001, 0x34000000, 0x33800000, 0x3EAAAAAB]
FLOAT_RR = ["fadd.s", "fsub.s", "fmul.s", "fdiv.s"]
FLOAT_FMA = ["fmadd.s", "fmsub.s", "fnmsub.s", "fnmadd.s"]
FLOAT_NO_RM = ["fsgnj.s", "fsgnjn.s", "fsgnjx.s", "fmin.s", "fmax.s", "feq.s", "flt.s", "fle.s"]
FLOAT_CONVERT = ["fcvt.w.s", "fcvt.wu.s", "fcvt.s.w", "fcvt.s.wu"]
ROUNDING = ["rne", "rtz", "rdn", "rup", "rmm", "dyn"]
FLOAT_CSRS = ["fflags", "frm", "fcsr"]
# Encodings that Zfinx makes illegal, all 32 bits long: flw, fsw, fmv.x.w,
# fmv.w.x, fadd.d, fadd.h, fmadd.q, rm 5 and 6 of fadd.s and fsqrt.s with rs2 1
FLOAT_ILLEGAL = [0x0000A007, 0x00002027, 0xE0000053, 0xF0000053, 0x02000053, 0x04000053,
                 0x06000043, 0x0000D053, 0x0000E053, 0x58100053]

# Peripheral programs: x28 is loaded with the upper bits of the address right
# before each access, so the sink register never steers anything. The
# responder has memory in the first PERIPH_BYTES, SLVERR in the next page and
# nothing (DECERR) at PERIPH_UNMAPPED.
PERIPH_MEM = 0x40000
PERIPH_SLVERR = 0x40001
PERIPH_UNMAPPED = 0x50000
PERIPH_BYTES = 1024


# Interrupt controller CSRs
MIRQEN0 = 0xBC0
MIRQTRIG0 = 0xBC4
MIRQTHRESH = 0xBC6
MIRQLEVEL = 0xBC7
MIRQVEC = 0xBC8
MIRQID = 0xBC9
MIRQPRIO0 = 0xBD0
NUM_IRQ = 64

# Handler frame: t0 to t2, x28, x29, mepc, mstatus, mirqlevel, then scratch
HANDLER_FRAME = 48
HANDLER_SCRATCH = 32

# Breakpoint comparators
MBPADDR0 = 0x7E0
MBPCTRL = 0x7E4

# Registers the debug module may overwrite: data registers that no handler,
# trap handler or end loop uses to hold an address or a saved value
DEBUG_WRITABLE = [r for r in POOL if r not in (5, 6, 7)]
DEBUG_READS = ["dpc", "dcsr", "mstatus", "mepc", "mcause", "mtval", "mscratch", "dscratch0",
               "mcycle", "minstret", "bc7", "bc2", "bc9", "bc6", "7c8", "fc0", "b03"]
# fflags, frm and fcsr by number
DEBUG_FLOAT_READS = ["1", "2", "3"]

# Register stacking: every interrupt entry writes a frame of 80 bytes below
# x2 (or below mscratch from U-mode), which the mret reads back. Handlers
# that lean on the frame clobber every register it holds and may rewrite
# the slots of t0 to t2 and a0 to a7, which the thread treats as data.
MSTACK = 0x7C9
STACK_FRAME_BYTES = 80
STACK_TEMPS = [1, 5, 6, 7, 10, 11, 12, 13, 14, 15, 16, 17, 28, 29, 30, 31]
STACK_DATA_SLOTS = [12] + list(range(16, 56, 4))
# Stack of the handlers entered from U-mode, whose top mscratch holds. The
# thread moves mscratch between two tops now and then.
MACHINE_STACK_BYTES = 1536
MACHINE_STACK_TOPS = [0, 192]


class Source:
    def __init__(self, number, edge, priority, kind):
        self.number = number
        self.edge = edge
        self.priority = priority
        self.kind = kind
        self.busy_until = 0


class TrafficPlan:
    """What runs beside one random program: interrupt lines, DMA, the
    peripheral responder and the debug module, all drawn from the seed."""

    def __init__(self, seed, mixed=False, float_ops=False, stack=False):
        rng = random.Random(seed * 7919 + 17)
        self.float_ops = float_ops
        self.stack = stack
        self.rng = rng
        self.slot_mode = seed % 2 == 1
        self.slot_phase = rng.randrange(16)
        self.end_cycle = rng.randint(5000, 9000)

        self.periph_latency = rng.randint(1, 8) if rng.random() < 0.7 else 0
        self.faults = rng.random() < 0.4

        self.draw_sources()
        self.events = []
        self.draw_schedule()
        self.debug = self.draw_debug() if rng.random() < 0.75 else []
        self.itcm_writes = self.draw_itcm_writes() if rng.random() < 0.4 else []
        self.patch_labels = []
        self.dma = self.draw_dma()

        # The mixed draws come from a second generator, so that the plain
        # programs of every seed stay as they were
        self.mixed = mixed
        if mixed:
            self.extra = random.Random(seed * 104729 + 31)
            if not self.itcm_writes and self.extra.random() < 0.5:
                self.itcm_writes = self.draw_itcm_writes(self.extra)
            if self.debug and self.extra.random() < 0.6:
                self.add_end_breakpoint()

    def draw_sources(self):
        rng = self.rng
        numbers = rng.sample(range(1, NUM_IRQ), rng.randint(4, 7) + 1)
        self.heartbeat = Source(numbers[0], False, 0, "none")
        self.sources = []
        for number in numbers[1:]:
            if self.sources and rng.random() < 0.25:
                priority = rng.choice(self.sources).priority
            else:
                priority = rng.randint(1, 15)
            kind = rng.choices(["plain", "nest", "ecall"], [5, 4, 2])[0]
            self.sources.append(Source(number, rng.random() < 0.5, priority, kind))

    def pulse(self, source, cycle, width):
        if cycle <= source.busy_until or cycle + width >= self.end_cycle - 100:
            return False
        self.events.append((cycle, source.number, 1))
        self.events.append((cycle + width, source.number, 0))
        source.busy_until = cycle + width
        return True

    # Lines: single requests, groups that rise together (priority and ties),
    # a second one while the first handler runs (nesting and tail chains),
    # and a level line held for a while (chains into the same source). The
    # heartbeat is an enabled source of priority 0, which never requests but
    # ends a waiting wfi. Its line stays high from the end on, so that no
    # wfi can wait for ever.
    def draw_schedule(self):
        rng = self.rng
        cycle = 250
        while cycle < self.end_cycle - 300 and len(self.events) < 200:
            cycle += rng.randint(20, 260)
            pattern = rng.random()
            first = rng.choice(self.sources)
            if pattern < 0.4:
                width = rng.randint(1, 4) if first.edge else rng.randint(3, 60)
                self.pulse(first, cycle, width)
            elif pattern < 0.65:
                for source in rng.sample(self.sources, rng.randint(2, 3)):
                    self.pulse(source, cycle + rng.choice([0, 0, 1, 3]), rng.randint(2, 40))
            elif pattern < 0.9:
                self.pulse(first, cycle, rng.randint(2, 30))
                self.pulse(rng.choice(self.sources), cycle + rng.randint(8, 45),
                           rng.randint(2, 30))
            else:
                self.pulse(first, cycle, rng.randint(60, 200))
        beat = 300
        while beat < self.end_cycle - 200:
            self.pulse(self.heartbeat, beat, rng.randint(1, 3))
            beat += rng.randint(150, 450)
        self.events.append((self.end_cycle - 100, self.heartbeat.number, 1))
        self.events.sort()

    # Halts at a random cycle, then each one some cycles after the last
    # resume. Each halt reads and writes registers and may step. The last
    # item ends well before the program's end loop does.
    def draw_debug(self):
        rng = self.rng
        items = []
        cycle = rng.randint(300, 1500)
        items.append(f"halt:{cycle}")
        latest = cycle
        while True:
            work = []
            reads = DEBUG_READS + (DEBUG_FLOAT_READS if self.float_ops else [])
            if self.stack:
                reads = reads + [f"{MSTACK:x}"]
            for _ in range(rng.randint(1, 5)):
                name = rng.choice(reads + [f"x{r}" for r in range(1, 32)])
                work.append(f"r:{name}")
            for _ in range(rng.randint(0, 2)):
                target = rng.choice(["mscratch", "dscratch0"] +
                                    [f"x{r}" for r in DEBUG_WRITABLE])
                # mscratch holds a stack pointer while stacking is on
                if self.stack and target == "mscratch":
                    target = "dscratch0"
                work.append(f"w:{target}:{rng.getrandbits(32):x}")
            rng.shuffle(work)
            steps = rng.randint(1, 4) if rng.random() < 0.4 else 0
            if steps:
                # prv 01 keeps the privilege the hart halted in
                work.append("w:dcsr:5")
                for _ in range(steps):
                    work += ["resume", "wait", "r:dpc"]
                work.append("w:dcsr:1")
            work.append("resume")
            items += work
            latest += 40 * len(work) + 60
            gap = rng.randint(60, 900)
            if latest + gap + 400 > self.end_cycle - 300 or len(items) > 60:
                break
            items.append(f"halt:+{gap}")
            latest += gap
        return items

    # Cycles of slave writes into ITCM while the hart runs. Each copies a word
    # of code onto itself, so the program stays the same while the write
    # flushes the BTIC and makes the hart refetch.
    def draw_itcm_writes(self, rng=None):
        rng = rng or self.rng
        cycles = []
        cycle = rng.randint(300, 600)
        while cycle < self.end_cycle - 300:
            cycles.append(cycle)
            cycle += rng.randint(150, 700)
        return cycles

    def draw_dma(self):
        rng = self.rng
        args = ["+dma_traffic", f"+dma_delay={rng.randint(0, 4)}",
                f"+dma_ready={rng.choice([40, 70, 100])}"]
        if rng.random() < 0.5:
            args.append("+dma_decerr")
        if rng.random() < 0.5:
            args += [f"+dma_double={rng.randint(1, 3)}", f"+dma_single={rng.randint(1, 3)}"]
        if rng.random() < 0.2:
            args.append("+dma_overlap")
        # Random ITCM writes with the hart held in reset
        if rng.random() < 0.4:
            args.append(f"+dma_hold={rng.randint(500, 3000)}")
        return args

    # The last halt arms a comparator with the debug action on the end loop,
    # which the thread reaches however long it runs, and waits for its halt.
    # Some also step there, which the comparator catches again.
    def add_end_breakpoint(self):
        rng = self.extra
        items = [f"w:{MBPADDR0 + 3:x}:@random_end_wait", f"w:{MBPCTRL:x}:88",
                 "resume", "wait", "r:dpc", "r:dcsr"]
        if rng.random() < 0.5:
            items += ["w:dcsr:5", "resume", "wait", "r:dpc", "r:dcsr", "w:dcsr:1"]
        items += [f"w:{MBPCTRL:x}:0", "resume"]
        assert self.debug[-1] == "resume"
        self.debug = self.debug[:-1] + items

    # Mixed programs also write partial words, two-word bursts and words of
    # the ITCM data, which the hart loads and stores meanwhile
    def mixed_itcm_writes(self):
        rng = self.extra
        items = []
        for cycle in self.itcm_writes:
            if self.patch_labels and rng.random() < 0.5:
                target = source = rng.choice(self.patch_labels)
                words = rng.choice([1, 2])
            else:
                words = rng.choice([1, 1, 2, 3])
                target = f"random_itcm_{rng.randrange(ITCM_BYTES // 8 - words + 1)}"
                source = f"random_itcm_{rng.randrange(ITCM_BYTES // 8 - words + 1)}"
            item = f"{cycle}:@{target}:@{source}:{words}"
            if rng.random() < 0.5:
                item += f":{rng.choice([0x0F, 0xF0, 0x3C, 0x01, 0x80, rng.randint(1, 254)]):02x}"
            items.append(item)
        return "+dma_itcm_write=" + ",".join(items)

    def tb_args(self):
        # The commit trace feeds the cover count of the whole set
        args = ["+trace", f"+slot_phase={self.slot_phase}"] + self.dma
        if self.periph_latency:
            args += [f"+periph_mem={PERIPH_MEM:x}000:{PERIPH_MEM:x}{PERIPH_BYTES - 1:03x}",
                     f"+periph_slverr={PERIPH_SLVERR:x}000:{PERIPH_SLVERR:x}fff",
                     f"+periph_latency={self.periph_latency}"]
        args.append("+irq=" + ",".join(f"{c}:{s}:{l}" for c, s, l in self.events))
        if self.debug:
            args.append("+dbg=" + ",".join(self.debug))
        if self.mixed and self.itcm_writes:
            args.append(self.mixed_itcm_writes())
        elif self.itcm_writes and self.patch_labels:
            labels = self.rng.choices(self.patch_labels, k=len(self.itcm_writes))
            args.append("+dma_itcm_write=" + ",".join(
                f"{cycle}:@{label}:@{label}:1" for cycle, label in zip(self.itcm_writes, labels)))
        return " ".join(args)


class Generator:
    def __init__(self, seed, blocks, faults, periph=0, traffic=None, float_ops=False):
        self.rng = random.Random(seed)
        self.float_ops = float_ops
        self.blocks = blocks
        self.faults = faults
        self.periph = periph
        self.traffic = traffic
        self.lines = []
        self.label = 0
        self.subroutines = []
        self.in_outer = False
        self.in_critical = False
        self.mixed = bool(traffic and traffic.mixed)
        self.stack = bool(traffic and traffic.stack)
        self.breaks = 0

    def emit(self, text):
        self.lines.append("  " + text)

    def new_label(self):
        self.label += 1
        return f"L{self.label}"

    def reg(self):
        return f"x{self.rng.choice(POOL)}"

    def value(self):
        if self.rng.random() < 0.3:
            return self.rng.choice(INTERESTING) & 0xFFFFFFFF
        return self.rng.getrandbits(32)

    def compressed(self, text):
        self.emit(".option push")
        self.emit(".option rvc")
        self.emit(text)
        self.emit(".option pop")

    # Straight-line instructions, safe inside loops and skipped regions
    def simple(self):
        kind = self.rng.choices(
            ["alu", "rvc", "load", "store", "mul", "div", "csr", "system", "periph", "irq", "float"],
            [30, 25, 12, 10, 8, 3, 4, 3, 10 if self.periph else 0,
             4 if self.traffic and not self.in_critical else 0, 30 if self.float_ops else 0])[0]
        getattr(self, "gen_" + kind)()

    def gen_alu(self):
        choice = self.rng.random()
        if choice < 0.45:
            self.emit(f"{self.rng.choice(ALU_RR)} {self.reg()}, {self.reg()}, {self.reg()}")
        elif choice < 0.75:
            self.emit(f"{self.rng.choice(ALU_RI)} {self.reg()}, {self.reg()}, "
                      f"{self.rng.randint(-2048, 2047)}")
        elif choice < 0.9:
            self.emit(f"{self.rng.choice(SHIFT_RI)} {self.reg()}, {self.reg()}, "
                      f"{self.rng.randint(0, 31)}")
        elif choice < 0.95:
            self.emit(f"lui {self.reg()}, {self.rng.randint(0, 0xFFFFF)}")
        else:
            self.emit(f"auipc {self.reg()}, {self.rng.randint(0, 0xFFFFF)}")

    def gen_rvc(self):
        rd = self.rng.choice(POOL)
        rs = self.rng.choice(POOL)
        small = self.rng.choice(COMPRESSED_POOL)
        small2 = self.rng.choice(COMPRESSED_POOL)
        nonzero = self.rng.choice([i for i in range(-32, 32) if i])
        forms = [
            f"c.addi x{rd}, {nonzero}",
            f"c.li x{rd}, {self.rng.randint(-32, 31)}",
            f"c.lui x{rd}, {self.rng.choice([self.rng.randint(1, 31), self.rng.randint(0xFFFE0, 0xFFFFF)])}",
            f"c.mv x{rd}, x{rs}",
            f"c.add x{rd}, x{rs}",
            f"c.slli x{rd}, {self.rng.randint(1, 31)}",
            f"c.srli x{small}, {self.rng.randint(1, 31)}",
            f"c.srai x{small}, {self.rng.randint(1, 31)}",
            f"c.andi x{small}, {self.rng.randint(-32, 31)}",
            f"c.sub x{small}, x{small2}",
            f"c.xor x{small}, x{small2}",
            f"c.or x{small}, x{small2}",
            f"c.and x{small}, x{small2}",
            f"c.lw x{small}, {4 * self.rng.randint(0, 31)}(s0)",
            f"c.sw x{small}, {4 * self.rng.randint(0, 31)}(s0)",
            f"c.lw x{small}, {4 * self.rng.randint(0, 31)}(s1)",
            f"c.lwsp x{rd}, {4 * self.rng.randint(0, 63)}(sp)",
            f"c.swsp x{rs}, {4 * self.rng.randint(0, 63)}(sp)",
            f"c.addi4spn x{small}, sp, {4 * self.rng.randint(1, 255)}",
            "c.nop",
        ]
        self.compressed(self.rng.choice(forms))

    def address(self, size):
        if self.rng.random() < 0.7:
            return "s0", self.rng.randrange(0, DTCM_BYTES, size) - DTCM_BYTES // 2
        return "s1", self.rng.randrange(0, ITCM_BYTES, size)

    def gen_load(self):
        op, size = self.rng.choice(LOADS)
        base, offset = self.address(size)
        self.emit(f"{op} {self.reg()}, {offset}({base})")

    def gen_store(self):
        op, size = self.rng.choice(STORES)
        base, offset = self.address(size)
        self.emit(f"{op} {self.reg()}, {offset}({base})")

    # A load or store on the master port; with faults some answer SLVERR or
    # DECERR or are misaligned
    def gen_periph(self):
        op, size = self.rng.choice(LOADS + STORES)
        base = PERIPH_MEM
        offset = self.rng.randrange(0, PERIPH_BYTES, size)
        if self.faults and self.rng.random() < 0.25:
            choice = self.rng.random()
            if choice < 0.4:
                base = self.rng.choice([PERIPH_SLVERR, PERIPH_UNMAPPED])
            elif size > 1:
                offset += self.rng.randrange(1, size)
        self.emit(f"lui x28, 0x{base:x}")
        self.emit(f"{op} {self.reg()}, {offset}(x28)")

    # A float instruction, at times on a special operand loaded just before
    # it. frm only ever holds a legal mode, except in fault programs, where a
    # dynamic-rm instruction may then trap as illegal.
    def gen_float(self):
        rng = self.rng
        if rng.random() < 0.35:
            special = f"x{rng.choice(POOL)}"
            self.emit(f"li {special}, 0x{rng.choice(FLOAT_SPECIAL):08x}")
            sources = [special, self.reg(), self.reg()]
            rng.shuffle(sources)
        else:
            sources = [self.reg(), self.reg(), self.reg()]
        rd = self.reg()
        mode = rng.choice(ROUNDING)
        choice = rng.random()
        if choice < 0.3:
            self.emit(f"{rng.choice(FLOAT_RR)} {rd}, {sources[0]}, {sources[1]}, {mode}")
        elif choice < 0.42:
            self.emit(f"{rng.choice(FLOAT_FMA)} {rd}, {sources[0]}, {sources[1]}, {sources[2]}, "
                      f"{mode}")
        elif choice < 0.47:
            self.emit(f"fsqrt.s {rd}, {sources[0]}, {mode}")
        elif choice < 0.67:
            self.emit(f"{rng.choice(FLOAT_NO_RM)} {rd}, {sources[0]}, {sources[1]}")
        elif choice < 0.7:
            self.emit(f"fclass.s {rd}, {sources[0]}")
        elif choice < 0.85:
            self.emit(f"{rng.choice(FLOAT_CONVERT)} {rd}, {sources[0]}, {mode}")
        elif choice < 0.9:
            self.emit(f"csrr {rd}, {rng.choice(FLOAT_CSRS)}")
        elif choice < 0.94:
            top = 7 if self.faults else 4
            self.emit(f"fsrmi {rd}, {rng.randint(0, top)}")
        elif choice < 0.97:
            self.emit(f"fsflags {rd}, {sources[0]}")
        elif self.faults:
            self.emit(f".word 0x{rng.choice(FLOAT_ILLEGAL):08x}")
        else:
            self.emit(f"csrw fcsr, {sources[0]}")
            # the upper bits of a random frm may be 5 to 7, so they are put right
            self.emit(f"fsrmi {rng.randint(0, 4)}")

    def gen_mul(self):
        self.emit(f"{self.rng.choice(MUL)} {self.reg()}, {self.reg()}, {self.reg()}")

    def gen_div(self):
        self.emit(f"{self.rng.choice(DIV)} {self.reg()}, {self.reg()}, {self.reg()}")

    def gen_csr(self):
        if self.rng.random() < 0.25:
            if self.stack:
                self.emit(f"la x28, random_machine_stack_top - "
                          f"{self.rng.choice(MACHINE_STACK_TOPS)}")
                self.emit("csrw mscratch, x28")
            else:
                self.emit(f"csrw mscratch, {self.reg()}")
        else:
            self.emit(f"csrr x{self.rng.choice(SINKS)}, {self.rng.choice(CSR_READS)}")

    # Instructions that redirect from WB: traps, fence.i and refetching CSR
    # writes. Every trap here is a 32-bit instruction, so the handler steps
    # over it by adding 4 to mepc.
    def gen_system(self):
        forms = ["ecall", "ebreak", "fence.i", "fence", "csrw mie, zero", "csrs mstatus, zero"]
        if self.traffic:
            # MEIE stays set, so that the schedule keeps reaching the hart
            forms.remove("csrw mie, zero")
            if self.traffic.slot_mode:
                forms += ["csrwi 0x7c8, 0", "csrwi 0x7c8, 1", "csrwi 0x7c8, 1"]
            if self.stack:
                # the enable stays set, FRAME and PFRAME are written back as read
                forms += [f"csrsi 0x{MSTACK:x}, 1", f"csrr x28, 0x{MSTACK:x}"]
        if self.faults:
            size = self.rng.choice([2, 4])
            load = "lh" if size == 2 else "lw"
            store = "sh" if size == 2 else "sw"
            odd = self.rng.randrange(1, size, 1) + 4 * self.rng.randint(0, 15)
            forms += [f"{load} {self.reg()}, {odd}(s0)", f"{store} {self.reg()}, {odd}(s1)",
                      f"lw {self.reg()}, {4 * self.rng.randint(0, 255)}(zero)",
                      f"sb {self.reg()}, {self.rng.randint(-2048, 2047)}(zero)",
                      f".word 0x{self.rng.choice([0x0000000B, 0x00004073, 0x02001013]):08x}"]
        self.emit(self.rng.choice(forms))

    # Interrupt controller work in the thread: wfi, threshold writes and
    # stretches with interrupts masked. In U-mode each of these traps as
    # illegal and the handler steps over it.
    def gen_irq(self):
        if self.mixed and self.traffic.extra.random() < 0.4:
            self.gen_controller_write()
            return
        choice = self.rng.random()
        if choice < 0.3:
            self.emit("wfi")
        elif choice < 0.65:
            threshold = self.rng.choice([0, 0, 1, 2, 3, 4, 6, 8, 15])
            self.emit(f"li x28, {threshold}")
            self.emit(f"csrw 0x{MIRQTHRESH:x}, x28")
        else:
            self.in_critical = True
            masked_meie = self.rng.random() < 0.3
            if masked_meie:
                self.emit("li x28, 0x800")
                self.emit("csrc mie, x28")
            else:
                self.emit("csrci mstatus, 8")
            for _ in range(self.rng.randint(1, 4)):
                self.simple()
            if self.mixed and self.traffic.extra.random() < 0.3:
                # wakes on a pending enabled source without a take
                self.emit("wfi")
            if masked_meie:
                self.emit("li x28, 0x800")
                self.emit("csrs mie, x28")
            else:
                self.emit("csrsi mstatus, 8")
            self.in_critical = False

    # Controller writes of the mixed programs: enables, edge pending bits,
    # priorities and triggers. The heartbeat stays enabled at priority 0,
    # so that every wfi still ends.
    def gen_controller_write(self):
        plan = self.traffic
        rng = plan.extra
        sources = plan.sources + [plan.heartbeat]
        kind = rng.choice(["enable", "enable", "pending", "priority", "trigger"])
        if kind == "priority":
            index = rng.choice(sorted({source.number // 8 for source in plan.sources}))
            word = 0
            for source in sources:
                if source.number // 8 == index and source is not plan.heartbeat:
                    priority = source.priority if rng.random() < 0.5 else rng.randint(1, 15)
                    word |= priority << (4 * (source.number % 8))
            csr = MIRQPRIO0 + index
        else:
            index = rng.choice(sorted({source.number // 32 for source in sources}))
            word = 0
            for source in sources:
                if source.number // 32 != index:
                    continue
                bit = 1 << (source.number % 32)
                if kind == "enable":
                    word |= bit if source is plan.heartbeat or rng.random() < 0.75 else 0
                elif kind == "pending":
                    word |= bit if rng.random() < 0.5 else 0
                elif source is not plan.heartbeat:
                    word |= bit if rng.random() < 0.5 else 0
            csr = {"enable": MIRQEN0, "pending": MIRQEN0 + 2, "trigger": MIRQTRIG0}[kind] + index
        self.emit(f"li x28, 0x{word:08x}")
        self.emit(f"csrw 0x{csr:x}, x28")

    # A comparator with the exception action on a 32-bit ALU instruction a
    # little ahead, which the trap handler steps over. Left on, it also
    # catches a debug resume at that instruction. The thread sets and clears
    # only its own enable, since comparator 3 belongs to the debug script.
    def gen_breakpoint(self):
        rng = self.traffic.extra
        label = f"random_break_{self.breaks}"
        self.breaks += 1
        index = rng.randrange(3)
        self.emit(f"la x28, {label}")
        self.emit(f"csrw 0x{MBPADDR0 + index:x}, x28")
        self.emit(f"li x28, {1 << index}")
        self.emit(f"csrs 0x{MBPCTRL:x}, x28")
        for _ in range(rng.randint(0, 2)):
            self.simple()
        self.lines.append(f"{label}:")
        self.gen_alu()
        if rng.random() < 0.5:
            self.emit(f"li x28, {1 << index}")
            self.emit(f"csrc 0x{MBPCTRL:x}, x28")

    # Control flow
    def gen_forward_branch(self):
        label = self.new_label()
        self.emit(f"{self.rng.choice(BRANCH)} {self.reg()}, {self.reg()}, {label}")
        for _ in range(self.rng.randint(0, 4)):
            self.simple()
        self.lines.append(f"{label}:")

    def gen_compressed_branch(self):
        label = self.new_label()
        op = self.rng.choice(["c.beqz", "c.bnez"])
        self.compressed(f"{op} x{self.rng.choice(COMPRESSED_POOL)}, {label}")
        for _ in range(self.rng.randint(0, 3)):
            self.simple()
        self.lines.append(f"{label}:")

    def gen_loop(self):
        label = self.new_label()
        if self.faults and self.rng.random() < 0.3:
            self.gen_btic_tag(label)
        self.emit(f"li s11, {self.rng.randint(1, 4)}")
        self.lines.append(f"{label}:")
        for _ in range(self.rng.randint(1, 5)):
            self.simple()
        self.emit("addi s11, s11, -1")
        if self.rng.random() < 0.5:
            self.emit(f"bnez s11, {label}")
        else:
            self.emit(f"blt zero, s11, {label}")

    # Lock (mostly) or unlock a BTIC entry for a loop head. QEMU has no such
    # CSRs, so only the fault programs, which it does not run, use them.
    def gen_btic_tag(self, label):
        lock = 1 if self.rng.random() < 0.8 else 0
        self.emit(f"li x28, {self.rng.randrange(16)}")
        self.emit("csrw 0x7c0, x28")
        self.emit(f"la x28, {label}")
        self.emit(f"ori x28, x28, {lock}")
        self.emit("csrw 0x7c1, x28")

    # A stretch of blocks run two or three times, so that its transfers find
    # their targets in the BTIC on later passes
    def gen_outer(self):
        if self.in_outer:
            self.simple()
            return
        self.in_outer = True
        label = self.new_label()
        self.emit(f"li t5, {self.rng.randint(2, 3)}")
        self.lines.append(f"{label}:")
        for _ in range(self.rng.randint(2, 6)):
            self.block()
        self.emit("addi t5, t5, -1")
        self.emit(f"bnez t5, {label}")
        self.in_outer = False

    def gen_jump(self):
        label = self.new_label()
        if self.rng.random() < 0.5:
            self.emit(f"j {label}")
        else:
            self.compressed(f"c.j {label}")
        for _ in range(self.rng.randint(0, 2)):
            self.simple()
        self.lines.append(f"{label}:")

    def gen_jalr(self):
        label = self.new_label()
        offset = self.rng.choice([0, 2, 4, -4, 8, 1])
        self.emit(f"la s10, {label} - {offset}")
        if offset == 0 and self.rng.random() < 0.5:
            self.compressed(self.rng.choice(["c.jr s10", "c.jalr s10"]))
        else:
            self.emit(f"jalr {self.reg()}, {offset}(s10)")
        for _ in range(self.rng.randint(0, 2)):
            self.simple()
        self.emit(".align 1")
        self.lines.append(f"{label}:")

    def gen_call(self):
        index = len(self.subroutines)
        name = f"sub_{index}"
        body = []
        saved, self.lines = self.lines, body
        for _ in range(self.rng.randint(1, 6)):
            self.simple()
        self.lines = saved
        self.subroutines.append((name, body))
        if self.rng.random() < 0.3:
            self.compressed(f"c.jal {name}")
        else:
            self.emit(f"jal ra, {name}")

    # A stretch in U-mode, entered through mret and left through ecall; CSR
    # accesses in it trap as illegal and the handler steps over them
    def gen_user(self):
        label = self.new_label()
        if self.traffic:
            # An entry between the mepc write and the mret would move mepc
            self.emit("csrci mstatus, 8")
        self.emit("li x28, 0x1800")
        self.emit("csrc mstatus, x28")
        self.emit(f"la x28, {label}")
        self.emit("csrw mepc, x28")
        self.emit("mret")
        self.lines.append(f"{label}:")
        for _ in range(self.rng.randint(1, 8)):
            self.simple()
        self.emit("ecall")

    def block(self):
        if self.mixed and self.traffic.extra.random() < 0.02:
            self.gen_breakpoint()
        if self.traffic and self.traffic.itcm_writes and self.rng.random() < 0.05:
            label = f"random_patch_{len(self.traffic.patch_labels)}"
            self.traffic.patch_labels.append(label)
            # two-word bursts of the mixed programs stay in one page
            self.lines.append("  .balign 16" if self.mixed else "  .balign 8")
            self.lines.append(f"{label}:")
        kind = self.rng.choices(
            ["simple", "forward", "cbranch", "loop", "jump", "jalr", "call", "user", "outer"],
            [60, 10, 4, 8, 5, 6, 5, 2, 3])[0]
        if kind == "simple":
            self.simple()
        else:
            getattr(self, {"forward": "gen_forward_branch", "cbranch": "gen_compressed_branch",
                           "loop": "gen_loop", "jump": "gen_jump", "jalr": "gen_jalr",
                           "call": "gen_call", "user": "gen_user",
                           "outer": "gen_outer"}[kind])()

    # Vector table, priorities, triggers and enables, then MEIE, MIE and MPIE
    def controller_setup(self):
        plan = self.traffic
        self.emit("la x28, random_irq_table")
        self.emit(f"csrw 0x{MIRQVEC:x}, x28")
        priority = [0] * (NUM_IRQ // 8)
        trigger = [0, 0]
        enable = [0, 0]
        for source in plan.sources + [plan.heartbeat]:
            priority[source.number // 8] |= source.priority << (4 * (source.number % 8))
            trigger[source.number // 32] |= int(source.edge) << (source.number % 32)
            enable[source.number // 32] |= 1 << (source.number % 32)
        for index, word in enumerate(priority):
            if word:
                self.emit(f"li x28, 0x{word:08x}")
                self.emit(f"csrw 0x{MIRQPRIO0 + index:x}, x28")
        for index in range(2):
            if trigger[index]:
                self.emit(f"li x28, 0x{trigger[index]:08x}")
                self.emit(f"csrw 0x{MIRQTRIG0 + index:x}, x28")
            self.emit(f"li x28, 0x{enable[index]:08x}")
            self.emit(f"csrw 0x{MIRQEN0 + index:x}, x28")
        if plan.slot_mode:
            self.emit("csrwi 0x7c8, 1")
        self.emit("li x28, 0x800")
        self.emit("csrw mie, x28")
        self.emit("li x28, 0x88")
        self.emit("csrs mstatus, x28")

    # One instruction of a handler body, on t0 to t2 and the frame's scratch
    def handler_instruction(self, kind):
        rng = self.rng
        temp = lambda: f"x{rng.choice([5, 6, 7])}"
        choice = rng.random()
        if choice < 0.35:
            self.emit(f"{rng.choice(ALU_RR)} {temp()}, {temp()}, {temp()}")
        elif choice < 0.5:
            self.emit(f"{rng.choice(ALU_RI)} {temp()}, {temp()}, {rng.randint(-2048, 2047)}")
        elif choice < 0.6:
            self.emit(f"{rng.choice(MUL + DIV[:1])} {temp()}, {temp()}, {temp()}")
        elif choice < 0.7:
            self.emit(f"lw {temp()}, {rng.randrange(0, DTCM_BYTES, 4) - DTCM_BYTES // 2}(s0)")
        elif choice < 0.75:
            self.emit(f"lw {temp()}, {rng.randrange(0, ITCM_BYTES, 4)}(s1)")
        elif choice < 0.85:
            self.emit(f"sw {temp()}, {rng.randrange(HANDLER_SCRATCH, HANDLER_FRAME, 4)}(sp)")
        elif choice < 0.95:
            self.emit(f"csrr {temp()}, {rng.choice(['mcycle', '0xbc9', '0xbc7', 'minstret'])}")
        elif kind == "ecall":
            self.emit("ecall")
        else:
            self.emit(f"divu {temp()}, {temp()}, {temp()}")

    # A plain handler saves what it uses. A nesting one also keeps mepc,
    # mstatus and mirqlevel and lets higher priorities in, and an ecall one
    # keeps them because its own trap overwrites them.
    def handler(self, source):
        kind = source.kind
        self.lines.append("  .align 2")
        self.lines.append(f"random_irq_{source.number}:")
        self.emit(f"addi sp, sp, -{HANDLER_FRAME}")
        saved = [5, 6, 7] + ([28, 29] if kind != "plain" else [])
        for index, reg in enumerate(saved):
            self.emit(f"sw x{reg}, {4 * index}(sp)")
        if kind != "plain":
            for offset, csr in ((20, "mepc"), (24, "mstatus"), (28, f"0x{MIRQLEVEL:x}")):
                self.emit(f"csrr x5, {csr}")
                self.emit(f"sw x5, {offset}(sp)")
        if kind == "nest":
            self.emit("csrsi mstatus, 8")
        for _ in range(self.rng.randint(2, 9)):
            self.handler_instruction(kind)
        if kind == "ecall" and self.rng.random() < 0.7:
            self.emit("ecall")
        if kind != "plain":
            self.emit("csrci mstatus, 8")
            for offset, csr in ((28, f"0x{MIRQLEVEL:x}"), (24, "mstatus"), (20, "mepc")):
                self.emit(f"lw x5, {offset}(sp)")
                self.emit(f"csrw {csr}, x5")
        for index, reg in enumerate(saved):
            self.emit(f"lw x{reg}, {4 * index}(sp)")
        self.emit(f"addi sp, sp, {HANDLER_FRAME}")
        self.emit("mret")

    # One instruction of a handler that leans on the frame: any register the
    # frame holds, the frame itself above the handler's own area, and float
    # work in the float programs, whose fcsr the frame brings back
    def stacked_handler_instruction(self, kind, area):
        rng = self.rng
        temp = lambda: f"x{rng.choice(STACK_TEMPS)}"
        kinds = ["alu", "alu_imm", "mul", "data_load", "code_load", "frame_load", "frame_store",
                 "data_store", "csr", "float", "last"]
        weights = [25, 12, 8, 8, 4, 12, 5, 5, 10, 20 if self.float_ops else 0, 4]
        if area:
            kinds.append("scratch_store")
            weights.append(5)
        choice = rng.choices(kinds, weights)[0]
        if choice == "alu":
            self.emit(f"{rng.choice(ALU_RR)} {temp()}, {temp()}, {temp()}")
        elif choice == "alu_imm":
            self.emit(f"{rng.choice(ALU_RI)} {temp()}, {temp()}, {rng.randint(-2048, 2047)}")
        elif choice == "mul":
            self.emit(f"{rng.choice(MUL + DIV)} {temp()}, {temp()}, {temp()}")
        elif choice == "data_load":
            self.emit(f"lw {temp()}, {rng.randrange(0, DTCM_BYTES, 4) - DTCM_BYTES // 2}(s0)")
        elif choice == "code_load":
            self.emit(f"lw {temp()}, {rng.randrange(0, ITCM_BYTES, 4)}(s1)")
        elif choice == "frame_load":
            self.emit(f"lw {temp()}, {area + rng.randrange(0, STACK_FRAME_BYTES, 4)}(sp)")
        elif choice == "frame_store":
            self.emit(f"sw {temp()}, {area + rng.choice(STACK_DATA_SLOTS)}(sp)")
        elif choice == "data_store":
            self.emit(f"sw {temp()}, {rng.randrange(0, DTCM_BYTES, 4) - DTCM_BYTES // 2}(s0)")
        elif choice == "scratch_store":
            self.emit(f"sw {temp()}, {rng.randrange(HANDLER_SCRATCH // 2, area, 4)}(sp)")
        elif choice == "csr":
            target = temp()
            csr = rng.choice(["mcycle", "0xbc9", "0xbc7", "minstret", f"0x{MSTACK:x}", "mscratch"])
            self.emit(f"csrr {target}, {csr}")
        elif choice == "float":
            self.stacked_handler_float(temp)
        elif kind == "ecall":
            self.emit("ecall")
        else:
            self.emit(f"divu {temp()}, {temp()}, {temp()}")

    # Rounding modes and flags of the handler's own, which the frame's fcsr
    # undoes on the return
    def stacked_handler_float(self, temp):
        rng = self.rng
        choice = rng.random()
        if choice < 0.45:
            self.emit(f"{rng.choice(FLOAT_RR)} {temp()}, {temp()}, {temp()}, "
                      f"{rng.choice(ROUNDING)}")
        elif choice < 0.6:
            self.emit(f"{rng.choice(FLOAT_CONVERT)} {temp()}, {temp()}, {rng.choice(ROUNDING)}")
        elif choice < 0.8:
            self.emit(f"fsrmi {temp()}, {rng.randint(0, 4)}")
        else:
            self.emit(f"fsflags {temp()}, {temp()}")

    # With stacking on, a handler keeps no register of the thread itself. A
    # nesting one only lets higher priorities in, since the frame's status
    # word brings mstatus and the levels back. An ecall one still keeps
    # mstatus and mirqlevel, because its own trap overwrites them and the
    # chain check of the mret reads them.
    def stacked_handler(self, source):
        kind = source.kind
        rng = self.rng
        area = HANDLER_SCRATCH if kind == "ecall" or rng.random() < 0.4 else 0
        self.lines.append("  .align 2")
        self.lines.append(f"random_irq_{source.number}:")
        if area:
            self.emit(f"addi sp, sp, -{area}")
        if kind == "ecall":
            for offset, csr in ((0, "mepc"), (4, "mstatus"), (8, f"0x{MIRQLEVEL:x}")):
                self.emit(f"csrr x5, {csr}")
                self.emit(f"sw x5, {offset}(sp)")
        if kind == "nest":
            self.emit("csrsi mstatus, 8")
        for _ in range(rng.randint(2, 12)):
            self.stacked_handler_instruction(kind, area)
        if kind == "ecall" and rng.random() < 0.7:
            self.emit("ecall")
        if kind != "plain":
            self.emit("csrci mstatus, 8")
        if kind == "ecall":
            for offset, csr in ((8, f"0x{MIRQLEVEL:x}"), (4, "mstatus"), (0, "mepc")):
                self.emit(f"lw x5, {offset}(sp)")
                self.emit(f"csrw {csr}, x5")
        if area:
            self.emit(f"addi sp, sp, {area}")
        self.emit("mret")

    def handlers(self):
        plan = self.traffic
        for source in plan.sources:
            if self.stack:
                self.stacked_handler(source)
            else:
                self.handler(source)

        # A source with no handler of its own reports 0x200 plus its number
        self.lines.append("  .align 2")
        self.lines.append("random_irq_stray:")
        self.emit(f"csrr x29, 0x{MIRQID:x}")
        self.emit("addi x29, x29, 0x200")
        self.emit("la x28, tohost")
        self.emit("sw x29, 0(x28)")
        self.lines.append("random_irq_stray_stop:")
        self.emit("j random_irq_stray_stop")

        handled = {source.number for source in plan.sources}
        self.lines.append("  .align 2")
        self.lines.append("random_irq_table:")
        for number in range(NUM_IRQ):
            target = f"random_irq_{number}" if number in handled else "random_irq_stray"
            self.emit(f".word {target}")

    def program(self, seed):
        out = [f"# Random program, seed {seed}"]
        if self.periph and not self.traffic:
            out.append(f"# tb-args: +periph_mem={PERIPH_MEM:x}000:{PERIPH_MEM:x}{PERIPH_BYTES - 1:03x} "
                       f"+periph_slverr={PERIPH_SLVERR:x}000:{PERIPH_SLVERR:x}fff "
                       f"+periph_latency={self.periph}")
        out += ['#include "ams_test.h"', "", "TEST_BEGIN", "  .option norvc"]
        self.emit(f"addi sp, sp, -{STACK_FRAME}")
        self.emit("la s0, random_dtcm + %d" % (DTCM_BYTES // 2))
        self.emit("la s1, random_itcm")
        self.emit("la x28, random_trap")
        self.emit("csrw mtvec, x28")
        # whole map open to U-mode, for an ISA simulator that checks PMP
        self.emit("li x28, -1")
        self.emit("csrw pmpaddr0, x28")
        self.emit("li x28, 0x1f")
        self.emit("csrw pmpcfg0, x28")
        if self.stack:
            self.emit("la x28, random_machine_stack_top")
            self.emit("csrw mscratch, x28")
            self.emit(f"csrwi 0x{MSTACK:x}, 1")
        if self.traffic:
            self.controller_setup()
        if self.float_ops:
            self.emit("fsrmi 0")
        for reg in POOL + SINKS:
            self.emit(f"li x{reg}, 0x{self.value():08x}")
        for _ in range(self.blocks):
            self.block()
        if self.traffic:
            # Run on until every line change and debug item has come
            self.emit(f"li x28, {self.traffic.end_cycle}")
            self.lines.append("random_end_wait:")
            self.emit("csrr x29, mcycle")
            self.emit("bltu x29, x28, random_end_wait")
        self.emit(f"addi sp, sp, {STACK_FRAME}")
        self.emit("TEST_PASS")
        self.lines.append("  .align 2")
        self.lines.append("random_trap:")
        self.emit("csrr x29, mcause")
        self.emit("csrr x28, mepc")
        self.emit("addi x28, x28, 4")
        self.emit("csrw mepc, x28")
        # an ecall from U-mode returns to M-mode
        self.emit("addi x28, x29, -8")
        self.emit("bnez x28, random_trap_return")
        self.emit("li x28, 0x1800")
        self.emit("csrs mstatus, x28")
        self.lines.append("random_trap_return:")
        self.emit("mret")
        for name, body in self.subroutines:
            self.lines.append("  .align 1")
            self.lines.append(f"{name}:")
            self.lines.extend(body)
            self.emit("ret")
        if self.traffic:
            self.handlers()
        self.lines.append("  .balign 256" if self.mixed else "  .align 3")
        self.lines.append("random_itcm:")
        for index in range(ITCM_BYTES // 4):
            if self.mixed and index % 2 == 0:
                self.lines.append(f"random_itcm_{index // 2}:")
            self.emit(f".word 0x{self.value():08x}")
        self.lines.append("  .data")
        self.lines.append("  .align 3")
        self.lines.append("random_dtcm:")
        for _ in range(DTCM_BYTES // 4):
            self.emit(f".word 0x{self.value():08x}")
        if self.stack:
            self.lines.append("  .balign 16")
            self.lines.append("random_machine_stack:")
            self.emit(f".space {MACHINE_STACK_BYTES}")
            self.lines.append("random_machine_stack_top:")
        if self.traffic:
            # Written last, since the ITCM writes name labels of the body
            out.insert(1, f"# tb-args: {self.traffic.tb_args()}")
        return "\n".join(out + self.lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--blocks", type=int, default=400)
    parser.add_argument("--faults", action="store_true",
                        help="add misaligned and out-of-map accesses and illegal instructions")
    parser.add_argument("--periph", action="store_true",
                        help="add peripheral loads and stores, with a latency from the seed")
    parser.add_argument("--traffic", action="store_true",
                        help="add an interrupt schedule, DMA traffic, peripheral accesses and "
                             "debug halts, all drawn from the seed")
    parser.add_argument("--mixed", action="store_true",
                        help="with --traffic, also controller writes from the thread, breakpoint "
                             "comparators and partial, multi-word and data ITCM writes")
    parser.add_argument("--stack", action="store_true",
                        help="with --traffic, turn register stacking on, with handlers that keep "
                             "no register themselves and entries from U-mode on their own stack")
    parser.add_argument("--float", dest="float_ops", action="store_true",
                        help="add Zfinx float instructions on random and special operands in "
                             "every rounding mode")
    parser.add_argument("--output", required=True)
    args = parser.parse_args()
    if args.mixed and not args.traffic:
        parser.error("--mixed needs --traffic")
    if args.stack and not args.traffic:
        parser.error("--stack needs --traffic")
    if args.traffic:
        plan = TrafficPlan(args.seed, args.mixed, args.float_ops, args.stack)
        generator = Generator(args.seed, args.blocks, plan.faults, plan.periph_latency, plan,
                              args.float_ops)
    else:
        latency = random.Random(args.seed).randint(1, 8) if args.periph else 0
        generator = Generator(args.seed, args.blocks, args.faults, latency, None, args.float_ops)
    text = generator.program(args.seed)
    with open(args.output, "w") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
