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
| AXI4 slave (TCM access for DMA and boot, ITCM writes in slots) | built |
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
make qemu-check   # ISA programs on the reference model and on QEMU, commit by commit
```

CI runs `make lint`, `make elab` and `make test`. The programs need Debian's
`gcc-riscv64-unknown-elf`. QEMU (Debian's `qemu-system-riscv`) stands in for
Spike as the ISA reference, because Spike is not served by the package
registries this project reaches.

The team's tool flow (simulator, synthesis, place and route, equivalence) is
described in `tools/README.rst`, and the documents start at `doc/index.rst`.

## Measured results

Measured from clean exports of the repository: the top-level tests, the FOC
run and synthesis at commit 23cb6bf, the unit tests at d89a042 (the master
and debug tests again at 23cb6bf), and `make formal` and `make mutants` at
02b75a8.

| figure | target | measured | measured by |
|---|---|---|---|
| unit tests | all pass | all 12 pass (decoder, fetch, issue, load-store unit, CSR file, multiply and divide, TCM, slave, master, interrupt controller, PMP, debug) | the `test-*` targets of `make test` |
| top-level runs against the reference model, every commit and its cycle | all pass | 133 of 133 pass | `make test-top` |
| IPC on the FOC step | at least 1.25 | 1.305 (2725 instructions in 2088 cycles over 16 steps) | `make ipc` |
| branch costs (BTIC hit, predicted-taken miss, mispredict or `jalr`) | 0, 2 and 4 cycles | equal to the model on `branches.S` and `target_offsets.S` (miss, mispredict, `jalr`) and on `btic_loops.S` and `btic_offsets.S` (hits) | `make test-top` |
| interrupt entry, from cycle 0 of the request to the handler in EX | 10 cycles | 10 cycles in `irq_latency.S` (the handler at every halfword offset) and in `irq_dma_strict.S` (DMA traffic in strict mode), one more only for a slot in cycle 0 or 1 (`irq_slot_hold.S`). `ams_irq_entry_checker` (handler issued seven unfrozen cycles after every take and chain) held in every run | `make test-top` |
| worst slack at 2.5 ns, ASAP7 slow corner | at least 0 | +37 ps, no failing endpoint, area 52,912 µm². A pre-layout estimate | `make synth` |
| layout of the eight units at 2.5 ns, slow and fast corners | every net routed, no router DRC violation, setup and hold slack at least 0, each routed netlist equal to its RTL | all eight met at commit a3a20a6: no unrouted net and no DRC violation, worst setup +60.7 ps (slow corner, back end), worst hold +14.9 ps (fast corner, DTCM), 8 of 8 proved (*Layout*) | `make pnr` |
| synthesized chip in the simulator from unknown state | one program passes, every control output known from reset on | `muldiv.S` passes at commit a3a20a6, no unknown control output | `make pnr` |
| formal proofs | all pass | 14 of 14 tasks and the 4 simulations of their checkers pass (*Formal proofs* gives the depths) | `make formal` |
| mutants (30 one-line faults drawn across the units) | every one killed, at most two waived | 29 killed, 1 waived with its reason (M005) | `make mutants` |
| line and branch coverage of the RTL | at least 90% | 99.5% of lines (2700 of 2713) and 99.3% of branches (1138 of 1146) over 201 runs, one exclusion with its reason | `make coverage` |
| cover points of the test plan | every point hit or excluded with its reason | 733 points, 731 hit, 2 excluded with their reasons, none missed (5 of 239 runs failed, for reasons outside the points, *Verification*, Cover point results) | `make coverage` |

## Known issues

- The chip is laid out unit by unit, because at 88,231 cells it is past the
  40,000 that the specification allows for one layout, and the proofs' small
  sizes still leave about 74,000. The units' ports to one another are timed
  against a budget of 30 % of the cycle, so a path between units is timed in full only
  before layout and in one whole-chip layout, whose equivalence check was
  stopped without an answer. The reset control, the slot counter and the
  top-level wiring are not laid out (*Layout*).
- Fetch ordering is proved only to a bounded depth (7 to 9 cycles from reset,
  10 in one run outside `make formal`), because the proof does not close by
  induction.
- The interrupt entry proof on the whole hart (`formal/irq/core.sby`) is
  written but not run. In simulation `ams_irq_entry_checker` checks the entry
  in every run.
- The reference model does not predict the refetch after a slave write into
  ITCM while the hart runs, so top-level DMA traffic writes ITCM only while
  the hart is in reset.
- QEMU disagrees with the hart on two PMP points (a misaligned access in a
  refused region, and a 32-bit fetch at a halfword offset), so the PMP
  programs are not cross-checked with QEMU.
- Coverage misses the hart's refetch after a slave write into ITCM while it
  runs, for the same reason, and a few lane-1 debug and divide-beside-trap
  arms (*Verification*, Coverage).
- Mutant M005 (the divider abort widened to every WB redirect) survives its
  test and is waived as equivalent by argument, not by a proof. It was killed
  by the same program in an earlier run on an older design.
- Slot mode together with peripheral accesses is not modelled, so no
  top-level program runs both; the master port page states the rule the
  design follows.
