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

Version 1.0. Every feature below is built, wired into the top level and
tested there by programs checked commit by commit and cycle by cycle against
the reference model. The programs named are examples, and the test plan
(*Test plan*, section *Release traceability*) lists them all.

| feature | top-level programs (examples) |
|---|---|
| top level, reset control (system reset, core reset synchronized on both edges), each reset alone in mid-traffic | `system_reset_mid_program`, `core_reset_mid_program`, `irq_core_reset`, `periph_system_reset_load`, `dma_slot_core_reset`, `debug_core_reset` |
| fetch with IF1 to IF3, SECDED correction in a fixed stage, 4-packet fetch queue and RVC aligner | `rvc`, `target_offsets`, `ecc_fetch_corrected`, `ecc_fetched_not_executed` |
| lookahead decoder with its static rule, and the 16-entry lockable BTIC (`mbticsel`, `mbtictag`) | `branches`, `btic_loops`, `btic_lock`, `btic_spans`, `btic_short_fill`, `dma_itcm_btic_lock` |
| RV32IMC decoder, dual issue and pairing, scoreboard and bypass | `alu_pairs`, `use_latency`, `c_kernels`, the random programs |
| two-stage multiplier, 18-cycle divider abandoned on interrupt | `muldiv`, `divide`, `irq_divide` |
| load-store unit (TCM read-modify-write, misalignment traps) | `loadstore`, `misaligned`, `store_rule`, `dtcm_first_store` |
| CSRs, M and U modes, precise traps, counters (`mhpmcounter3` to `6`) | `csr_rules`, `umode`, `exceptions`, `counters`, `ecc_slots` |
| PMP (16 regions, TOR, NA4, NAPOT, lock) on fetch, BTIC hits, loads and stores | `pmp_entries`, `pmp_exec`, `pmp_data`, `pmp_lock`, `pmp_mprv` |
| SECDED on both TCMs, scrubbing and error captures | `ecc_data`, `ecc_dtcm_scrub`, `ecc_itcm_data`, `ecc_slave_read` |
| interrupt controller (64 sources, 16 levels, threshold, vectoring, nesting, tail chains, `wfi`) | `irq_latency`, `irq_nesting`, `irq_chain`, `irq_mispredict`, `irq_vector_double`, `irq_wfi` |
| debug, core side (halt, resume, step, `ebreak`, four breakpoint comparators, register access) | `debug_halt`, `debug_step`, `debug_trigger`, `debug_ebreak`, `debug_resume_itcm` |
| AXI4 slave with strict and slot arbitration, ITCM writes while the hart runs | `dma_boot`, `dma_slot_mode`, `dma_itcm_patch`, `dma_itcm_irq`, `dma_itcm_mret_chain` |
| AXI4 master (one single-beat access at a time, precise bus errors) | `periph_lat9`, `periph_errors`, `periph_irq_error`, `periph_wrong_path` |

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

Measured at commit 21a1a9b in a clean clone with an empty home folder by
`.ci/run` (lint, elaboration, tests, mutants, proofs and coverage, 32
minutes). `make ipc` and `make synth` were run on the same RTL, and `make pnr` on the RTL of each
unit as it stands here (*Layout*, section *Results*, names the commit of each
unit). The register header is `sw/include/ams_regs.h`.

| figure | target | measured | measured by |
|---|---|---|---|
| unit tests | all pass | all 12 pass (decoder, fetch, issue, load-store unit, CSR file, multiply and divide, TCM, slave, master, interrupt controller, PMP, debug) | the `test-*` targets of `make test` |
| top-level runs against the reference model, every commit and its cycle | all pass | 213 of 213 pass and none is listed as a known failure, among them 39 random programs with interrupt, DMA (ITCM included while the hart runs), peripheral and debug traffic | `make test-top` |
| IPC on the FOC step | at least 1.25 | 1.305 (2725 instructions in 2088 cycles over 16 steps) | `make ipc` |
| branch costs (BTIC hit, predicted-taken miss, mispredict or `jalr`) | 0, 2 and 4 cycles | equal to the model on `branches.S` and `target_offsets.S` (miss, mispredict, `jalr`), on `btic_loops.S` and `btic_offsets.S` (hits) and on the `btic_short_fill*.S` programs | `make test-top` |
| interrupt entry, from cycle 0 of the request to the handler in EX | 10 cycles | 10 cycles in `irq_latency.S` (the handler at every halfword offset), `irq_dma_strict.S` and `dma_itcm_irq*.S`, one more only for a slot in cycle 0 or 1 (`irq_slot_hold.S`). `ams_irq_entry_checker` holds in every run, and `formal-core-entry_prove` proves it on the whole hart | `make test-top`, `make formal` |
| worst slack at 2.5 ns, ASAP7 slow corner, whole chip before layout | at least 0 | +198.7 ps (no negative path), 90,284 cells, area 53,181 µm² | `make synth` |
| layout of the ten units at 2.5 ns, slow (WC) and fast (BC) corners | every net routed, no router DRC violation, setup and hold slack at least 0, each routed netlist equal to its RTL | met by all ten, see the table below: no unrouted net, no DRC violation, 10 of 10 proved equal | `make pnr` |
| synthesized chip in the simulator from unknown state | one program passes, every control output known from reset on | `muldiv.S` passes (`tohost` in cycle 7959), no unknown control output | `make pnr` |
| formal proofs | all pass | 16 of 16 tasks and the 4 simulations of their checkers pass. The interrupt entry on the whole hart closes by induction at depth 9, and its cover task reaches an entry and the handler's issue from reset. Fetch ordering is bounded at 7 to 9 cycles (*Formal proofs* gives every depth) | `make formal` |
| mutants (30 one-line faults drawn across the units) | every one killed, at most two waived | 29 killed and M005 proved equivalent (`make formal-mutant-m005`), none waived | `make mutants` |
| line and branch coverage of the RTL | at least 90% | 100.0% of lines (2794 of 2794) and 99.9% of branches (1162 of 1163) over 280 runs, one exclusion with its reason | `make coverage` |
| cover points of the test plan | every point hit or excluded with its reason | 733 points, 731 hit, 2 excluded with their reasons, none missed | `make coverage` |

Layout by unit (`make pnr`). Slack in ps at 2.5 ns, with the recovery and
removal checks of the reset pins. Cells are standard cells after layout,
hold buffers included.

| unit | cells | area µm² | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|
| `ams_fetch` | 47,383 | 6,002 | +131.3 | +88.5 | +570.5 | +17.7 |
| `ams_backend` | 45,972 | 5,812 | +79.1 | +56.0 | +138.5 | +17.9 |
| `ams_irq` | 5,731 | 751 | +581.1 | +45.1 | +772.9 | +17.6 |
| `ams_pmp` | 3,339 | 350 | +374.6 | +337.9 | +668.4 | +269.7 |
| `ams_itcm` (8 macros) | 3,824 | 389 | +647.4 | +56.9 | +802.7 | +20.5 |
| `ams_dtcm` (4 macros) | 2,436 | 260 | +608.6 | +46.7 | +781.2 | +19.1 |
| `ams_axi_slave` | 7,028 | 871 | +125.2 | +32.0 | +163.3 | +17.8 |
| `ams_axi_master` | 1,093 | 119 | +83.9 | +40.6 | +142.3 | +19.9 |
| `ams_reset_ctrl` | 31 | 3.7 | +1416.3 | +102.0 | +1570.8 | +20.9 |
| `ams_slot_counter` | 42 | 4.8 | +828.7 | +38.6 | +892.0 | +21.6 |

The chip is laid out unit by unit, because at about 90,000 cells it is past
the 40,000 that the specification allows for one layout, and the proofs'
small sizes still leave about 74,000. A port between units is timed in each
unit's layout against a budget of 30 % of the cycle, so a path through two
units is timed in full by the whole chip's synthesis. Only the wiring of
`ams_core` and `ams_top`, with a few gates there, is in no unit (*Layout*).

## Known issues

- Fetch ordering is proved only to 7 to 9 cycles from reset, short of the 13
  cycles that a BTIC miss, the commit of its fill, a hit on it and a redirect
  after it need. Two attempts to close it by induction failed (an undecided
  PDR run, and k-induction that needs data invariants on every stage that
  holds halfwords), and a bounded run 13 cycles deep is out of reach. The
  ordering across a filled entry is checked in simulation by the fetch unit
  test's order checker, and the proof's cover task reaches the whole
  sequence at cycle 12.
- The interrupt entry proof on the whole hart assumes that the TCMs are ready
  and that no slot falls inside the hold of an entry, which the slot counter
  guarantees in the chip (*Formal proofs*). The debugger is free in it.
- QEMU orders a misaligned access to a refused PMP region differently from
  the hart (both are legal), so `pmp_misaligned.S` is left out of the QEMU
  cross-check. Every other PMP program is cross-checked.
- The reference model leaves some error reports unknown, and those reads are
  not compared at the top level: the ITCM capture and `mhpmcounter5` after an
  error in a word that fetch may read, a capture after a flushed load or
  store that may have read a bad word, and slave reads during a run. Scrubs
  and captures of loads, stores, data reads of ITCM and slave writes are
  compared. The unit tests of the TCMs and of the CSR file check the rest.
- The testbench's bus model does not check that the master port keeps its
  valid signals low while `rst_ni` is asserted, and no top-level program
  distinguishes the cycle in which an interrupt line held through a core
  reset reaches the controller (the first read comes in cycle 6).
- No program has a transfer that hit the BTIC before a slave write's flush
  and commits paired behind a peripheral access after it.
- The layout's hold constraint carries the same 50 ps clock uncertainty as
  setup, which costs about 19,500 hold buffers in fetch and the back end.
  Both units are under 40,000 cells as synthesized (31,855 and 34,368) and
  pass it after layout because of these buffers.
