# Amidships-MCU

Amidships-MCU is a deterministic real-time RISC-V core complex: one in-order,
dual-issue RV32IMC hart (Zicsr, Zifencei, M and U modes) with a 64 KiB
instruction TCM and a 32 KiB data TCM, both protected by SECDED. There is no
cache and no dynamic prediction, and every instruction has a fixed cost that a
reference model predicts to the cycle. It is written in SystemVerilog for
ASAP7 at 400 MHz.

```
                   irq_i     dbg_*
                     |         |
        +------------v---------v------------------------------------+
        |  ams_core        interrupt controller, debug, PMP         |
        |                                                           |
        |  IF1 -> IF2 -> IF3 -> queue -> ID -> EX -> MEM -> WB      |
        |  BTIC   ITCM   SECDED  aligner  issue ALUs  LSU   CSRs    |
        |         PMP   lookahead         x2    mul   load  traps   |
        |               decoder                 div   store commit  |
        +------+--------------------------------+-----------+-------+
               | fetch (both banks)             | data      | m_axi_*
               |        +-----------------------+           | AXI4 master
               |        |                       |           v 32-bit
        +------v--------v------+    +-----------v---------+
        | ITCM 64 KiB          |    | DTCM 32 KiB         |
        | even and odd banks   |    | one bank            |
        | arbiter, initializer |    | arbiter, initializer|
        | scrubber, capture    |    | scrubber, capture   |
        +----------^-----------+    +-----------^---------+
                   |                            |
                   +------------+---------------+
                                |  slot counter
                         s_axi_* AXI4 slave, 64-bit (DMA and boot)
```

## Features

Built means the RTL is in the repository, wired into the top level, and
passes its own unit test where it has one.

| feature | status |
|---|---|
| shared package, top level with its final ports | built |
| reset control (system reset, core reset synchronized on both edges) | built |
| SECDED encoder, syndrome and correction | built |
| TCM arbiters, initializer, scrubber, error capture, RAM wrapper, slot counter | built |
| fetch, lookahead decoder, fetch queue and aligner | built |
| BTIC (16 lockable entries, pending fills, flushes, `mbticsel` and `mbtictag`) | built |
| RV32IMC decoder with RVC expansion | built |
| ALU, branch compare, register file | built |
| two-stage multiplier, 18-cycle divider | built |
| issue, pairing, scoreboard, release rule, trap and commit | built |
| load-store unit (TCM read-modify-write, misalignment traps) | built |
| CSR file and counters (`mhpmcounter3` to `6`) | built |
| PMP registers and checks on fetch, BTIC hits, loads and stores | built |
| interrupt controller (64 sources, priorities, nesting, tail chains, `wfi`) | built |
| debug, core side (halt, resume, step, breakpoints, register access) | built |
| AXI4 slave (TCM access for DMA and boot, ITCM writes and the reads of partial ITCM writes in slots, refetch of the running hart) | built |
| AXI4 master (peripheral bus, one single-beat access at a time) | built |

## Building and testing

Every command runs from the repository root, and outputs go to `build/`
(`BUILD_DIR` moves them).

```
make lint     # Verilator -Wall and slang at full and proof sizes, Verible format check
make test     # unit tests and top-level programs, with assertions on
make elab     # synthesis front end: latches, loops, undriven and multiply driven nets
make synth    # synthesis of the full-size design with a timing estimate
make pnr      # layout of every unit at both corners, equivalence, gate-level run
make formal   # proofs at small sizes
make ipc      # instructions per cycle of the FOC step
make coverage # line and branch coverage and the cover points, under Verilator
make mutants  # each row of the mutant table against its test
make qemu-check   # ISA, BTIC and PMP programs on the reference model and on QEMU, commit by commit
```

CI (`.ci/run`) runs `make lint`, `make elab`, `make test`, `make mutants`,
`make formal` and `make coverage`. The programs need Debian's
`gcc-riscv64-unknown-elf`. QEMU (Debian's `qemu-system-riscv`) stands in for
Spike as the ISA reference, because Spike is not served by the package
registries this project reaches. `make synth` and `make pnr` run outside CI,
before a release.

The team's tool flow (simulator, synthesis, place and route, equivalence) is
described in `tools/README.rst`, and the documents start at `doc/index.rst`.

## Measured results

Measured at commit 9ee0b4e in a clean clone with an empty home folder by
`.ci/run` (lint, elaboration, tests, mutants, proofs and coverage), with
`make ipc` and `make synth` at the same RTL. The layout figures come from
`make pnr` at a3a20a6 for every unit and again at 66ece46, the RTL of this
commit, for the back end and the slave port, the two units whose RTL changed
after a3a20a6. Later commits change documents, the model's notes and one
cover point.

| figure | target | measured | measured by |
|---|---|---|---|
| unit tests | all pass | all 12 pass (decoder, fetch, issue, load-store unit, CSR file, multiply and divide, TCM, slave, master, interrupt controller, PMP, debug) | the `test-*` targets of `make test` |
| top-level runs against the reference model, every commit and its cycle | all pass | 174 of 174 pass and none is listed as a known failure, among them 26 random programs with interrupt, DMA (ITCM included while the hart runs), peripheral and debug traffic | `make test-top` |
| IPC on the FOC step | at least 1.25 | 1.305 (2725 instructions in 2088 cycles over 16 steps) | `make ipc` |
| branch costs (BTIC hit, predicted-taken miss, mispredict or `jalr`) | 0, 2 and 4 cycles | equal to the model on `branches.S` and `target_offsets.S` (miss, mispredict, `jalr`), on `btic_loops.S` and `btic_offsets.S` (hits) and on the `btic_short_fill*.S` programs (misses undone by a take, a flush or a halt) | `make test-top` |
| interrupt entry, from cycle 0 of the request to the handler in EX | 10 cycles | 10 cycles in `irq_latency.S` (the handler at every halfword offset), `irq_dma_strict.S` and `dma_itcm_irq*.S` (slave writes into ITCM beside entries and chains), one more only for a slot in cycle 0 or 1 (`irq_slot_hold.S`). `ams_irq_entry_checker` held in every run, and `formal-core-entry_prove` proves it on the whole hart | `make test-top`, `make formal` |
| worst slack at 2.5 ns, ASAP7 slow corner, whole chip before layout | at least 0 | -29.3 ps (total -546 ps), 89,795 cells, area 53,095 µm². A miss, see the known issues | `make synth` |
| layout of the eight units at 2.5 ns, slow and fast corners | every net routed, no router DRC violation, setup and hold slack at least 0, each routed netlist equal to its RTL | all eight met at a3a20a6, and the back end and slave port again at 66ece46: no unrouted net and no DRC violation, worst setup +78.1 ps (slow corner, back end), worst hold +14.9 ps (fast corner, DTCM), 8 of 8 proved (*Layout*) | `make pnr` |
| synthesized chip in the simulator from unknown state | one program passes, every control output known from reset on | `muldiv.S` passes, no unknown control output, at a3a20a6 and at 66ece46 | `make pnr` |
| formal proofs | all pass | 15 of 15 tasks and the 4 simulations of their checkers pass. The interrupt entry on the whole hart closes by induction at depth 9, fetch ordering is bounded at 7 to 9 cycles (*Formal proofs* gives every depth) | `make formal` |
| mutants (30 one-line faults drawn across the units) | every one killed, at most two waived | 29 killed and M005 proved equivalent (`make formal-mutant-m005`), none waived | `make mutants` |
| line and branch coverage of the RTL | at least 90% | 99.9% of lines (2738 of 2740) and 99.8% of branches (1150 of 1152) over 241 runs, one exclusion with its reason | `make coverage` |
| cover points of the test plan | every point hit or excluded with its reason | 733 points, 731 hit, 2 excluded with their reasons, none missed (the cover point of a slave write in a read's return cycle was corrected after the CI run and measured again by `make coverage` in the same clone) | `make coverage` |

## Known issues

- The whole chip misses 2.5 ns before layout: `make synth` gives -29.3
  ps at the slow corner. The worst path runs from the fetch queue's head
  pointer through the aligner and the issue decision back to the queue's
  entries. The figure moves by more than 100 ps between commits that change a
  line elsewhere. A path from the BTIC's fill ring through the ITCM arbiter's
  grant into the slave port's held copy (-112 ps) was fixed by registering the
  snoop, and the queue path has not been worked on yet.
- The chip is laid out unit by unit, because at about 88,000 cells it is past
  the 40,000 that the specification allows for one layout, and the proofs'
  small sizes still leave about 74,000. The units' ports to one another are
  timed against a budget of 30 % of the cycle, so a path between units is
  timed in full only before layout and in one whole-chip layout, whose
  equivalence check was stopped without an answer. The reset control, the
  slot counter and the top-level wiring are not laid out (*Layout*).
- Fetch ordering is proved only to 7 to 9 cycles from reset, short of the 13
  cycles that a BTIC miss, the commit of its fill, a hit on it and a redirect
  after it need. Two attempts to close it by induction failed (an undecided
  PDR run, and k-induction that needs data invariants on every stage that
  holds halfwords), and a bounded run 13 cycles deep is out of reach. The
  ordering across a filled entry is checked in simulation only, by the fetch
  unit test's order checker, and the proof's cover task reaches the whole
  sequence at cycle 12.
- The interrupt entry proof on the whole hart assumes that the debugger sends
  nothing, that the TCMs are ready and that no slot falls inside the hold of
  an entry. It has no cover task, and its helper invariants have no
  simulator twin (*Formal proofs*).
- QEMU orders a misaligned access to a refused PMP region differently from
  the hart (both are legal), so `pmp_misaligned.S` is left out of the QEMU
  cross-check. Every other PMP program is cross-checked.
- The order of an `mret` that could tail-chain in the first unfrozen cycle
  after a slave write's slot is not settled by the specification. The model
  lets the refetch drop it, and no program places a chain there.
- The layout's hold constraint carries the same 50 ps clock uncertainty as
  setup, which costs about 13,000 hold buffers in fetch and the back end.
