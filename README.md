# Amidships-MCU

Amidships-MCU is a deterministic real-time RISC-V core complex: one in-order,
dual-issue RV32IMC hart (Zicsr, Zifencei, M and U modes) with a 64 KiB
instruction TCM and a 32 KiB data TCM, both protected by SECDED. There is no
cache and no dynamic prediction, and every instruction has a fixed cost that a
reference model predicts to the cycle. A second copy of the hart, the
checker hart, runs two cycles behind it in delayed lockstep and reports any
difference to the chip's safety controller. It is written in SystemVerilog
for ASAP7 at 400 MHz.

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

The lockstep sits beside the hart. The interrupt synchronizers sit ahead of
the split, so both harts see the same synchronized lines.

```
 every hart input --+------------------------> main hart ----> outputs --+-> 3 flops --+
  (one struct)      |                                                    |             |
                    +-> 2 flops -> checker hart -> outputs -> 1 flop ----|-------------+-> XOR, OR per group
                                                                         v                  -> 8 group flags
                                                              TCMs, ports, bus                  lockstep_error_o
```

## Features

Version 1.1. Every feature below is built, wired into the top level and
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
| delayed lockstep (`LOCKSTEP`, on by default): checker hart two cycles behind the main hart, eight compared groups, sticky error and group flags with a clear, comparator self-test (`lockstep_error_o`, `lockstep_groups_o`, `lockstep_clear_i`, `lockstep_test_i`, `lockstep_test_fail_o`) | every program with the error checked low, `lockstep_self_test`, `lockstep_core_reset_clear`, `lockstep_regfile_main`, `lockstep_regfile_checker`, `lockstep_regfile_overwritten`, `lockstep_input_delay`, `lockstep_system_reset`, `lockstep_test_short`, and the `test-lockstep0` runs without the checker hart |
| single-precision FPU on integer registers (Zfinx): every F instruction but the loads, stores and moves, IEEE 754 binary32 with subnormals, all five rounding modes and the five flags in hardware, `fflags`, `frm` and `fcsr`; one fused multiply-add datapath in EX, MEM and WB (use latency 2) and an iterative `fdiv.s` and `fsqrt.s` (18 cycles, abandoned on interrupt like a divide) | `fpu_arith`, `fpu_special`, `fpu_sign_injection`, `fpu_illegal`, `fpu_csr`, `fpu_timing`, `fpu_irq_divide`, `fpu_irq_pipeline`, `fpu_slot_mode`, `fpu_debug`, `fpu_lockstep_pipeline`, `foc_float`, the `random_float_*` and `float_traffic_*` programs, the FPU unit test and the SoftFloat check |

The comparison covers the hart: fetch, BTIC, back end, CSRs, PMP, interrupt
controller and debug. Everything the two harts share is outside it: the TCM
arrays (each hart checks the SECDED code on its own copy of the read data),
both TCM arbiters with their initializers and scrubbers, the slave and master
ports, the reset control, the slot counter, the interrupt synchronizers and
the lockstep unit itself. A fault there reaches both harts alike and is not
flagged. A difference in a compared output in cycle `t` sets
`lockstep_error_o` in cycle `t + 4`. With `LOCKSTEP` at 0 neither the checker
hart nor the lockstep unit is built, and `lockstep_test_fail_o` follows
`lockstep_test_i`, so a safety controller's start-up test fails. The
interface page (*Interface*, section *Delayed lockstep*) gives every rule, and
*Delayed lockstep* the design.

## Building and testing

Every command runs from the repository root, and outputs go to `build/`
(`BUILD_DIR` moves them).

```
make lint     # Verilator -Wall and slang at full and proof sizes, with and without the checker hart, Verible format check
make test     # unit tests and top-level programs, with assertions on
make elab     # synthesis front end on both builds: latches, loops, undriven and multiply driven nets
make synth    # synthesis of the full-size design with a timing estimate
make pnr      # layout of every unit at both corners, equivalence, gate-level run
make formal   # proofs at small sizes
make ipc      # instructions per cycle of the FOC step
make coverage # line and branch coverage and the cover points, under Verilator
make mutants  # each row of the mutant table against its test
make qemu-check   # ISA, BTIC and PMP programs on the reference model and on QEMU, commit by commit
```

CI (`.ci/run`) runs `make -k -j$(nproc) ci`, which builds the programs and
then runs `make lint`, `make elab`, `make formal`, `make coverage`, `make
test` and `make mutants` under one job server, the long proofs first. On the
8-core developer machine that is 8 job slots. Each part leaves a stamp when it
passes, and the run fails when any part failed or did not run. The programs need Debian's
`gcc-riscv64-unknown-elf`. QEMU (Debian's `qemu-system-riscv`) stands in for
Spike as the ISA reference, because Spike is not served by the package
registries this project reaches. `make synth` and `make pnr` run outside CI,
before a release. Both synthesize at high effort: `make synth` the whole chip,
and `make pnr` each unit and the chip of its gate-level run. `make
pnr-budgets`, which writes the port budgets of the units, synthesizes the
chip with the units kept at high effort too. The gate-level run of `make pnr`
runs two programs on the synthesized chip, `muldiv.S` and the float program
`fpu_csr.S`.

The team's tool flow (simulator, synthesis, place and route, equivalence) is
described in `tools/README.rst`, and the documents start at `doc/index.rst`.

## Measured results

Measured at commit a845a32 in a clean clone with an empty home folder by
`.ci/run` (lint, elaboration, tests, mutants, proofs and coverage, 28 min 29 s
of wall time and 214 min of CPU time with 8 job slots on the 8-core
developer machine). Every part passed there except the mutants, where two
rows (M006 and M024) still pointed at lines that an edit above them had
moved by one. They were pointed at their lines again and then killed by
their tests, and `make mutants` was run again over the whole table. Later
commits change documents and that table, the port budgets and the
synthesis effort of the layout, the lint waivers and an FPU package that no
module uses yet. `make ipc` and `make synth` were run on the same RTL of the
hart. `make pnr-budgets` and `make pnr` were run on commit 537f0d9, which
holds the FPU and the changes of the RTL to the fetch queue and the
load-store unit (*Layout*, section *Results*). The register header is `sw/include/ams_regs.h`.

| figure | target | measured | measured by |
|---|---|---|---|
| unit tests | all pass | all 13 pass (decoder, fetch, issue, load-store unit, CSR file, multiply and divide, TCM, slave, master, interrupt controller, PMP, debug, lockstep unit) | the `test-*` targets of `make test` |
| top-level runs against the reference model, every commit and its cycle, `lockstep_error_o` low in every cycle | all pass | 261 of 261 pass and none is listed as a known failure, among them 39 random programs with interrupt, DMA (ITCM included while the hart runs), peripheral and debug traffic, 30 lockstep programs (fault runs, self-tests, resets and clears) and 12 programs run again on the build without the checker hart with the same commit and cycle counts, and 11 checks that must fail and do (among them `tb_catches_valid_in_reset` and four on the lockstep compare) | `make test-top` |
| IPC on the FOC step | at least 1.25 | 1.305 (2725 instructions in 2088 cycles over 16 steps) | `make ipc` |
| branch costs (BTIC hit, predicted-taken miss, mispredict or `jalr`) | 0, 2 and 4 cycles | equal to the model on `branches.S` and `target_offsets.S` (miss, mispredict, `jalr`), on `btic_loops.S` and `btic_offsets.S` (hits) and on the `btic_short_fill*.S` programs | `make test-top` |
| interrupt entry, from cycle 0 of the request to the handler in EX | 10 cycles | 10 cycles in `irq_latency.S` (the handler at every halfword offset), `irq_dma_strict.S` and `dma_itcm_irq*.S`, one more only for a slot in cycle 0 or 1 (`irq_slot_hold.S`). `ams_irq_entry_checker` holds in every run, and `formal-core-entry_prove` proves it on the whole hart | `make test-top`, `make formal` |
| lockstep detection, from a differing compared output to `lockstep_error_o` | 4 cycles | 4 cycles with the expected groups in each of the fault runs (`lockstep_*.S`, register file, fetch address, a pipeline register of every stage, `mstatus`, `mepc`, BTIC fill and locked entry, interrupt level, both delay lines), and proved on the lockstep unit at full width by k-induction | `make test-top`, `make formal-lockstep-detect` |
| worst slack at 2.5 ns, ASAP7 slow corner, whole chip before layout | at least 0 | −503.3 ps with both harts, the FPU and the lockstep unit (180,581 cells, area 66,826 µm²), at high synthesis effort, on commit 537f0d9 by the chip synthesis of `make pnr` (the script and effort of `make synth`). Before the FPU, `make synth` gave +117.6 ps on commit 731960d (see *Known issues*) | `make pnr`, `make synth` |
| layout of the twelve units at 2.5 ns, slow (WC) and fast (BC) corners, with port budgets that add up to one cycle | every net routed, no router DRC violation, setup and hold slack at least 0, each routed netlist equal to its RTL | every net routed, no DRC violation, 12 of 12 proved equal, hold met everywhere. Setup is missed in 7 units (see the table below and *Known issues*) | `make pnr` |
| port budgets: the budgets of the pieces of every timed path between units add up to at most the cycle less the setup uncertainty | at most 2,450 ps | 2,450.0 ps at worst, over 7,126 path ends, with 49 windows for paths through a unit | `make pnr-budgets` |
| synthesized chip in the simulator from unknown state | `muldiv.S` and a float program pass, every control output known from reset on, `lockstep_error_o` known and low | `muldiv.S` (`tohost` in cycle 7959) and `fpu_csr.S` (`tohost` in cycle 8503) pass, no unknown control output, `lockstep_error_o` low in every cycle | `make pnr` |
| formal proofs | all pass | 22 of 22 tasks, the 7 simulations of their checkers, and the 7 faults planted in a copy of the lockstep unit (each caught by its proof and its simulation) pass. The interrupt entry on the whole hart closes by induction at depth 9, and the lockstep detection rules close by induction at full width. Fetch ordering is bounded at 7 to 9 cycles from reset and at 7 cycles from a warm BTIC start (*Formal proofs* gives every depth) | `make formal` |
| mutants (one-line faults drawn across the units, four of them in the lockstep unit) | every one killed, at most two waived | 33 killed and M005 proved equivalent (`make formal-mutant-m005`) over 34 rows, none waived | `make mutants` |
| line and branch coverage of the RTL | at least 90% | 100.0% of lines (2847 of 2847) and 99.9% of branches (1184 of 1185) over 317 runs, one exclusion with its reason | `make coverage` |
| cover points of the test plan | every point hit or excluded with its reason | 746 points, 744 hit, 2 excluded with their reasons, none missed | `make coverage` |

Layout by unit (`make pnr` on commit 537f0d9). Slack in ps at 2.5 ns, with
the recovery and removal checks of the reset pins. Cells are standard cells
after layout, hold buffers included. The checker hart is a second instance of
the same units and reuses their layouts.

| unit | cells | hold buffers | area µm² | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|
| `ams_fetch` | 35,588 | 3,145 | 5,145 | −95.1 | +65.3 | +5.8 | +19.5 |
| `ams_backend` | 39,988 | 1,061 | 5,384 | −95.8 | +66.1 | −29.7 | +19.7 |
| `ams_irq` | 4,050 | 1 | 568 | −37.7 | +72.9 | +27.5 | +21.5 |
| `ams_pmp` | 3,083 | 0 | 333 | +75.0 | +248.3 | +175.4 | +175.4 |
| `ams_itcm` (8 macros) | 2,363 | 0 | 275 | −63.3 | +69.6 | +4.6 | +21.7 |
| `ams_dtcm` (4 macros) | 1,914 | 0 | 227 | −75.7 | +71.1 | −12.0 | +22.7 |
| `ams_axi_slave` | 5,455 | 43 | 735 | −9.5 | +42.3 | +26.4 | +21.0 |
| `ams_axi_master` | 794 | 1 | 97 | −23.7 | +56.2 | +7.7 | +25.0 |
| `ams_reset_ctrl` | 23 | 4 | 3.0 | +55.5 | +74.4 | +143.7 | +23.9 |
| `ams_slot_counter` | 31 | 1 | 4.0 | +4.0 | +79.8 | +38.0 | +23.8 |
| `ams_lockstep` | 16,548 | 2,189 | 2,223 | +38.0 | +62.7 | +58.1 | +17.4 |
| `ams_fpu` | 8,090 | 7 | 976 | +173.1 | +67.5 | +288.3 | +20.3 |

The chip is laid out unit by unit, because at about 181,000 cells it is far
past the 40,000 that the specification allows for one layout. Every port
between units is due at a time taken from the whole chip's timing, with the
driving unit's output delay and the receiving unit's input delay adding up to
one cycle, and both counted from the clock at one of the unit's own flops so
that both sides see the same edge after the clock tree. A path that passes
straight through a unit gets a window of its own from one path of the whole
chip, and `make pnr-budgets` checks that the budgets of every path between
units add up to at most one cycle less the uncertainty. Setup carries 50 ps
of clock uncertainty and hold 20 ps. Hold buffers fell from 23,472 under the
old constraints (ten units, 30 % of the cycle outside each unit on every
port, 50 ps on hold) to 6,452 over the twelve units, 3,145 of them in the
fetch unit. Only the wiring of `ams_core` and `ams_top`, with a few gates
there, is in no unit (*Layout*).

## Known issues

- Setup is missed after layout in seven of the twelve units under the port
  budgets that add up to one cycle (`make pnr` on commit 537f0d9, with the
  FPU and the late-select changes of the fetch queue and the load-store
  unit). Best slack at the slow corner, with the worst path: fetch −95.1 ps
  (`btic_check_word_fault_i` to `id_instr_o`), back end −95.8 ps
  (`irq_csr_hit_i` to the chip pin `sleep_o`, and −29.7 ps at the fast
  corner on `irq_csr_hit_i` to `slot_hold_o`), DTCM −75.7 ps (`data_req_i`
  to `snoop_o`, and −12.0 ps at the fast corner on `data_req_i` to
  `slave_gnt_o`), ITCM −63.3 ps (`fetch_req_i` to `slave_gnt_o`), interrupt
  controller −37.7 ps (`csr_addr_i` to `csr_hit_o`), master port −23.7 ps
  (`hart_block_i` to `rsp_o`) and slave port −9.5 ps (`itcm_gnt_i` to
  `itcm_write_done_o`). Most are short paths straight through a unit, whose
  window or port delays leave little more than the path's delay in the
  chip's netlist and nothing for the two port buffers of the layout. The
  late-select paths improved (fetch `id_issue_cnt_i` −147.2 to −58.4 ps,
  back end `itcm_snoop_i` −133.1 to −80.0 ps) but still miss. A window
  allowance for port buffers was tried in the budget script and refused by
  its path-sum check (2,514.5 ps, and 2,489.9 ps with a smaller allowance),
  so it was not laid out. The budget script's worst path sum is 2,450.0 ps,
  the cycle less the uncertainty (*Layout*, *Open misses*).
- The whole chip's synthesis misses 2.5 ns by 503.3 ps at high effort on
  commit 537f0d9 (180,581 cells), on the main hart's path from the fetch
  queue's `head_ptr_q` through the back end's issue logic back into the
  queue's `entry_q`. It met by 117.6 ps on commit 731960d, before the FPU and
  the late-select changes. The figure comes from the chip synthesis of
  `make pnr`, which runs the script and effort of `make synth`. `make synth`
  itself has not been run on that commit, and the change that lengthened
  the path has not been found (*Layout*, *Whole chip*).
- Fetch ordering is proved only to bounded depths. From reset it holds for 7
  to 9 cycles, short of the 13 that a BTIC miss, the commit of its fill, a
  hit on it and a redirect after it need. From a warm BTIC start, in which
  every valid entry holds a line as a fill would collect it, the order of the
  offered instructions holds for 7 cycles, which reaches a hit on such an
  entry, a miss and a redirect after the hit. That start rests on an
  assumption about the entries that `ams_btic_line_checker` checks in
  simulation but no proof shows, and it does not check the bytes a hit
  supplies. Two attempts to close the proof by induction failed.
- Three self-test rules of the lockstep unit (a test fails on a group without
  a difference, only with a cause, and in the exact cycle) are proved only to
  24 cycles in `make formal`. Two runs over one whole walk (352 and 353
  cycles) take over 4 minutes each, which would put CI past its half hour,
  so they run outside CI in `make formal-lockstep-walk`. Both passed there
  on commit 9cfb4cf, in 254 and 250 seconds (*Formal proofs*).
- A fault run that flips a bit in the main hart leaves the reference model
  behind, so from the flip on it checks the lockstep outputs and the
  program's own result, not every commit. The fault runs on the pipeline
  registers, the BTIC fill and the locked entry accept the groups that the
  testbench's own compare finds, because the bit was chosen by trial. Under
  Verilator, switching off the disturbed hart's assertions switches off
  every assertion, so the coverage runs of the fault programs run without
  checkers from the flip on.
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
- No top-level program distinguishes the cycle in which an interrupt line
  held through a core reset reaches the controller (the first read comes in
  cycle 6).
