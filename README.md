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

Version 1.4.1. Every feature below is built, wired into the top level and
tested there by programs checked commit by commit and cycle by cycle against
the reference model. The programs named are examples, and the test plan
(*Test plan*, section *Release traceability*) lists them all.

| feature | top-level programs (examples) |
|---|---|
| top level, reset control (system reset, core reset synchronized on both edges, every hart output into logic that keeps running blocked a cycle before the hart reset), each reset alone in mid-traffic, boot address checks | `system_reset_mid_program`, `core_reset_mid_program`, `irq_core_reset`, `periph_system_reset_load`, `dma_slot_core_reset`, `debug_core_reset`, `core_reset_block_slot_320`, `core_reset_block_ecc_itcm_dropped`, `boot_addr_odd` |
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
| hardware register stacking to DTCM on interrupt entry (`mstack`, off after reset): the 16 caller-saved registers, `mepc`, a status word and `fcsr` in an 80-byte frame written in the ten cycles after the take while the handler is fetched, restored by `mret`, so a handler is a C function behind a call and an `mret`; nesting, tail chains with a frame, the exchange with `mscratch` from U-mode, the frame's own PMP check and every frame fault. These programs run against the reference model alone, since QEMU has no such feature | `stack_entry`, `stack_nested_c`, `stack_context_switch`, `stack_user_entry`, `stack_chain`, `stack_mret_sweep`, `stack_chain_arrival`, `stack_hs1_exceptions` to `stack_hs5_vector_double`, `stack_owed_slots`, `stack_bad_base`, `stack_frame_ecc`, `stack_dma_frame`, `stack_float`, `stack_debug`, the core and system reset programs, the `stack_*traffic_*` random programs, `foc_stack`, `lockstep_stack_frame` |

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
make reset-paths   # synthesis with the hart block nets named, and the hart reset path check (doc/layout.rst)
make pnr      # layout of the whole chip at both corners, equivalence, gate-level runs
make formal   # proofs at small sizes
make formal-lockstep-walk   # the two whole-walk runs of the lockstep self-test (outside make formal and CI)
make ipc      # instructions per cycle of the FOC step
make coverage # line and branch coverage and the cover points, under Verilator
make mutants  # each row of the mutant table against its test
make qemu-check   # ISA, BTIC, PMP and float programs on the reference model and on QEMU, commit by commit
```

CI (`.ci/run`) runs `make -k -j$(nproc) ci`, which builds the programs and
then runs `make lint`, `make elab`, `make formal`, `make coverage`, `make
test` and `make mutants` under one job server, the long proofs first. On the
8-core developer machine that is 8 job slots. Each part leaves a stamp when it
passes, and the run fails when any part failed or did not run. The programs need Debian's
`gcc-riscv64-unknown-elf`. QEMU (Debian's `qemu-system-riscv`) stands in for
Spike as the ISA reference, because Spike is not served by the package
registries this project reaches. `make synth` and `make pnr` run outside CI,
before a release. Both synthesize the whole chip at high effort, and `make
pnr` lays it out in one piece and runs three programs on the routed netlist,
`muldiv.S`, the float program `fpu_csr.S` and the stacking program
`stack_frame_pmp.S`.

The team's tool flow (simulator, synthesis, place and route, equivalence) is
described in `tools/README.rst`, and the documents start at `doc/index.rst`.

## Measured results

Measured in a clean clone with an empty home folder by `.ci/run` at commit
11bc1af, which holds release 1.4's RTL: lint, elaboration, the tests and
the 46 mutant rows passed, and two parts failed. In coverage, the Verilator
runs of three `core_reset_block_slot_*` programs failed on the interrupt
entry and stacking checkers, which Verilator disables a cycle later than
the simulator at the edge at which the hart reset asserts. In formal, the
task `stack_restore` `return_issue_pmp_off` had no answer from yices after
75 minutes and was stopped, which ended the run at 76 min 1 s of wall time
and 185 min of CPU time with 8 job slots on the 8-core developer machine,
beside the layout run. The checkers now stop at a core reset's block, and
that task now runs on bitwuzla. On the commit that made those two changes
`make coverage` and `make formal-sva` passed, and the task passed alone
(k-induction at depth 12 in about 4 minutes), but `.ci/run` was not run again. `make synth`, `make
pnr` and `make ipc` were run on the release RTL. The register header is
`sw/include/ams_regs.h`.

| figure | target | measured | measured by |
|---|---|---|---|
| unit tests | all pass | all 14 pass (decoder, fetch, issue, load-store unit, CSR file, multiply and divide, TCM, slave, master, interrupt controller, PMP, debug, lockstep unit, FPU with 565,556 pipelined ops and about 6,700 divides and square roots a run against the model) | the `test-*` targets of `make test` |
| top-level runs against the reference model, every commit and its cycle, `lockstep_error_o` low in every cycle | all pass | 365 of 365 pass and none is listed as a known failure, among them the boot address programs, the core reset block programs (a held slot, an ECC report and the debug and status ports in the first blocked cycle, 16 resets at successive phases with the checker hart), the short-queue programs at the proof sizes with values compared, 25 stacking programs, 6 random stacking programs with traffic, the stacked FOC step and its stacking-off twin, the float programs, the programs with interrupt, DMA, peripheral and debug traffic, the lockstep programs, the runs without the checker hart and the checks that must fail | `make test-top` |
| IPC on the FOC step | at least 1.25 | 1.305 (2725 instructions in 2088 cycles over 16 steps). A figure below the target fails both `make test` and `make ipc` | `make ipc`, and the result `foc_ipc` of `make test-top` |
| the float FOC step in single precision (`-march=rv32imc_zfinx`) | no target; the model predicts its cycles | 2961 instructions in 3725 cycles over 16 steps (232.8 cycles a step), IPC 0.795, equal to the model and bit for bit equal to a host build | `make ipc` |
| float use latencies | 2 for every float op but `fdiv.s` and `fsqrt.s`, 18 for those | equal to the model on `fpu_timing.S` and `fp_timing.S`; commit and flags in the third moving cycle after issue (the eighteenth for `fdiv.s` and `fsqrt.s`) and nothing from a flushed op, proved on the whole hart by induction | `make test-top`, `make formal-fpu_latency-prove` |
| float arithmetic of the reference model against Berkeley SoftFloat (RISC-V configuration, through `softfloatpy`) | no mismatch | 374,069 directed and 1,830,000 random cases over every instruction and rounding mode, no mismatch | `make test-softfloat` |
| branch costs (BTIC hit, predicted-taken miss, mispredict or `jalr`) | 0, 2 and 4 cycles | equal to the model on `branches.S` and `target_offsets.S` (miss, mispredict, `jalr`), on `btic_loops.S` and `btic_offsets.S` (hits) and on the `btic_short_fill*.S` programs | `make test-top` |
| interrupt entry, from cycle 0 of the request to the handler in EX | 10 cycles | 10 cycles in `irq_latency.S` (the handler at every halfword offset), `irq_dma_strict.S` and `dma_itcm_irq*.S`, one more only for a slot in cycle 0 or 1 (`irq_slot_hold.S`). `ams_irq_entry_checker` holds in every run, and `formal-core-entry_prove` proves it on the whole hart | `make test-top`, `make formal` |
| interrupt entry with register stacking on, from cycle 0 of the request to the handler in EX | 10 cycles | 10 cycles in every stacking program, and `ams_irq_entry_checker` holds in every run; a handler whose first instruction is a load or store issues in `w+9` as *Timing* specifies (`stack_handler_access`). The whole-hart proofs with stacking free, and with stacked takes but no stacked `mret`, had no answer (*Known issues*) | `make test-top` |
| stacked entry: frame writes, the handler's loads and stores, its first commit, a frame fault | the fixed cycles of *Timing*, section *Register stacking* (frame in `w+1` to `w+10`, loads and stores from `w+9`, first commit and frame fault in `w+11`) | equal to the model in `stack_entry`, `stack_handler_access`, `stack_hs4_pmp_frame` (each of the ten writes refused), `stack_bad_base` and the random stacking programs; the frame's contents checked by the programs and by `ams_stack_frame_checker` in every run | `make test-top` |
| stacked `mret`, from its first WB cycle to the first returning instruction's issue | 12 cycles (a plain `mret` 4) | equal to the model in `stack_entry`, `stack_mret_sweep`, `stack_nested_c` and `stack_context_switch`; a chain during the reads enters in 10 cycles (`stack_chain_arrival`, `stack_chain_ecc`). With stacked takes and every PMP entry held off, the reads, the restored registers and CSRs, the read faults, the commit in `m+11` and the return's issue are proved on the whole hart by induction, and `ams_stack_restore_checker` holds the same rules in every run | `make test-top`, `make formal-stack_restore-prove_pmp_off`, `make formal-stack_restore-return_issue_pmp_off` |
| the FOC step in a C interrupt handler behind a call and an `mret`, with stacking | no target; the model predicts its cycles | 278.9 cycles a step in the handler; 13 cycles from the request to the handler's first read of `mcycle` and 26 from its last read to the thread's, against 44 and 34 with stacking off and a handler that saves its registers itself | `make ipc` |
| lockstep detection, from a differing compared output to `lockstep_error_o` | 4 cycles | 4 cycles with the expected groups in each of the fault runs (`lockstep_*.S`, register file, fetch address, a pipeline register of every stage, `mstatus`, `mepc`, BTIC fill and locked entry, interrupt level, both delay lines), and proved on the lockstep unit at full width by k-induction | `make test-top`, `make formal-lockstep-detect` |
| worst slack at 2.5 ns, ASAP7 slow corner, whole chip before layout | at least 0 | +80.3 ps (TNS 0) on the release 1.4.1 RTL with both harts, their FPUs, their stacking sequencers and the lockstep unit (197,384 cells, area 68,992 µm²), at high synthesis effort, worst path in the checker hart's FPU (`ex_q` to `ex_mem_q`). `make synth` fails on a figure below 0 ps or on a log it cannot read one from | `make synth` |
| size of the stacking sequencer of one hart, synthesized alone | no target | `ams_stack` with its frame data path 10,231 cells (330 flops, 1,192.5 µm²) and `mstack` 38 cells, so about 20,500 cells for both harts before the whole chip is optimized together | `make synth-unit UNIT=ams_stack`, `UNIT=ams_csr_stack` |
| layout of the whole chip in one piece at 2.5 ns, slow (WC) and fast (BC) corners | every net routed, no router DRC violation, setup and hold slack at least 0, routed netlist equal to its RTL | release 1.4.1: every net routed, no DRC violation, setup met (+52.5 ps WC, +469.6 ps BC) and hold met (+45.5 ps WC, +14.4 ps BC), with 232,827 cells and the 12 macros on a die of 421.9 µm by 421.9 µm. The routed netlist is proved equal to the RTL by a chain of three proofs (27 modules against their RTL in 275 s, the netlist with the units kept against the flat one in 265 s, the flat one against the routed one in 23 s) | `make pnr` |
| routed chip in the simulator from unknown state | `muldiv.S`, a float program and a stacking program pass, every control output known from reset on, `lockstep_error_o` known and low | on the release 1.4.1 layout `muldiv.S` (`tohost` in cycle 7959) and `fpu_csr.S` (cycle 8503) and the stacking program `stack_frame_pmp.S` (cycle 7747) pass, no unknown control output, `lockstep_error_o` low in every cycle | `make pnr` |
| formal proofs | all pass | 25 of the 26 tasks of `make formal` passed in the CI run, and the 26th (`stack_restore` `return_issue_pmp_off`), which had no answer there from yices, passed alone on bitwuzla; the 9 simulations of their checkers, the 7 faults planted in a copy of the lockstep unit and the 2 planted in a copy of the hart's float path (each caught by its proof and its simulation) pass. The interrupt entry on the whole hart, with the FPU and with stacking held off, closes by induction at depth 9, the float latency rule by induction at depth 6, and the lockstep detection rules by induction at full width. Fetch ordering is bounded at 7 to 9 cycles from reset and at 7 cycles from a warm BTIC start (*Formal proofs* gives every depth). The two whole-walk runs of the lockstep self-test, now outside `make formal`, passed on commit 39001e3 (about 4 minutes each). The stacked `mret` closes by induction at depth 5, and the return's issue at depth 12, with stacked takes and the PMP held off; the stacked take's proofs have no answer (*Known issues*) | `make formal`, `make formal-lockstep-walk` |
| mutants (one-line faults drawn across the units, four of them in the lockstep unit, six in the FPU and six in the stacking sequencer) | every one killed, at most two waived | 43 killed, M005 (`make formal-mutant-m005`, with stacking held off), M039 (eqy) and M046 (`make formal-mutant-m046`) proved equivalent over 46 rows, none waived | `make mutants` |
| line and branch coverage of the RTL | at least 90% | 100.0% of lines (3712 of 3712) and 99.9% of branches (1593 of 1594) over 408 runs, one exclusion with its reason | `make coverage` |
| cover points of the test plan | every point hit or excluded with its reason | 1210 points, 1208 hit and 2 excluded with their reasons, among them the owed-slot points `two_slots_owed` and `slot_due_while_owed_taken` (`stack_owed_slots`), `chain_keeps_frame`, the odd boot address points and the block points of `ams_hart_isolate` | `make coverage` |

The chip is laid out in one piece by `make pnr`, with both harts and their
FPUs and stacking sequencers, the lockstep unit and the 12 TCM macros, from
one netlist of the whole chip and its own constraints. The specification lets
a block of more than 40,000 cells be laid out at reduced sizes or unit by
unit, but it does not forbid one layout of the whole, and the router takes
the chip from netlist to GDS in about 10 minutes on 3 cores. Slack is
in ps at 2.5 ns, with the recovery and removal checks of the reset pins, and
cells are standard cells after layout, hold buffers included (*Layout*). The
figures are those of `make pnr` on the release 1.4.1 RTL, in which both
syntheses keep constant and equal registers so that the chain of
equivalence proofs can pair them. The column *1.3* is the layout of release
1.3 from the same flow.

| figure | WC | BC | WC 1.3 | BC 1.3 |
|---|---|---|---|---|
| setup slack | +52.5 | +469.6 | −65.2 | +475.7 |
| hold slack | +45.5 | +14.4 | +51.9 | +16.6 |

| figure | value | 1.3 |
|---|---|---|
| standard cells | 232,827 (18,778 hold buffers), 31,905 µm² | 237,779 (15,078 hold buffers), 32,363 µm² |
| macros | 12, 40,644 µm² | the same |
| die | 421.9 µm by 421.9 µm, utilization 41.6 % | 423.9 µm by 423.9 µm, 41.4 % |
| routed nets | 236,435, none unrouted, no router DRC violation | 241,194, none unrouted, none |
| wall time of the layout | 572 s on 3 cores | 1,301 s |
| equivalence with the RTL | proved by the chain of three links (275 s, 265 s, 23 s) | proved (294 s, 214 s, 35 s) |

The tightest path at the slow corner runs from the slave port's write queue
(`queue_q` of `ams_axi_slave`'s write channel) to the chip output `sleep_o`
(+52.5 ps). Chip outputs must be valid 1.5 ns before the clock at the chip
pin, while the clock reaches the launching flop about 400 ps after the pin,
so such a path has about 550 ps for the flop and its logic.

## Known issues

- `.ci/run` takes longer than its half hour: 48 min 32 s at 0fee91e with
  316 min of CPU time beside other work, and 76 min 1 s at 11bc1af, where
  one proof task without an answer was stopped after 75 minutes (see
  *Measured results*), so the release 1.4 RTL has no CI time of a whole
  passing run. The
  machine is busy with the checks from start to end, so only less work
  shortens it. The simulator's runs of the top-level programs cost the most
  CPU (about 100 to 130 minutes), then the coverage runs (about 50) and the
  proofs (about 35). The multi-seed DMA programs are the most expensive
  single results (`dma_slot_mode` 240 CPU seconds and `dma_slot_core_reset`
  210 for four seeds each). No test, seed or proof has been dropped to save
  time.
- The whole-hart proofs of stacked takes have no answer. `make
  formal-stack-prove` (program free) and `make formal-stack-save` (no
  stacked `mret` in the program) hold the 10-cycle entry for stacked takes
  and check every frame doubleword against the register and CSR values
  after the take. Both pass their base case at depth 9, and their last
  induction steps, after every induction counterexample was closed by a
  helper, ran for 44 and 47 minutes without an answer. They are not part of
  `make formal`. The same properties run as concurrent assertions
  (`ams_stack_frame_checker`) in every top-level run and hold in all of
  them. These tasks replace the entry proof's `handler_issues_in_seventh_cycle`
  by a form in which a handler whose first instruction is a load or store
  issues in `w+9` after a stacked take, as *Timing* specifies.
- The stacked `mret` is proved in `make formal` only with stacked takes
  and every PMP entry held off (`make formal-stack_restore-prove_pmp_off`
  and `-return_issue_pmp_off`). With the PMP free it is proved by two tasks
  outside `make formal` that count only together (`make
  formal-stack_restore-pmp_equal`, 17 s, and `-prove_pmp_shared`, 74 s,
  both run by hand on the landed commit's proof files), while the direct
  task (`make formal-stack_restore-prove`) had no answer after 13 minutes.
  A chain that ends a stacked `mret`'s reads, and a stacked take after such
  an `mret`, are in no closed proof and are checked in simulation (*Formal
  proofs*, sections *Stacked interrupt entry* and *Stacked mret*).
- Further attempts on the stacked takes, with the multiply, divide and
  float results cut free, under bitwuzla and boolector, and at depth 6,
  had no answer within 20 minutes or failed at the shorter depth. A save
  task with the frame tracker's PMP check taken from the sequencer's units
  passes (11 minutes), but it counts only with a proof that the two checks
  are equal, which had no answer (*Formal proofs*).
- The proofs written before stacking (the hart's interrupt entry, the float
  latency rule and the two M005 tasks) assume that `mstack.EN` and FRAME stay
  clear, so they cover the hart with stacking off, as before it existed.
  With stacking free they did not close.
- The stacked take's cover from reset (`make formal-stack-cover`, about 16
  minutes) is left out of `make formal` for its length.
- The fetch queue keeps its three whole next states picked by the issue
  count. A form that picked only each entry's source and mask shortened the
  fetch unit's own path but made the whole chip miss 2.5 ns by 503.3 ps
  through the issue logic, so it was taken back. In the one-piece layout
  the path from `id_issue_cnt_i` meets (*Layout*).
- The float latency proof cuts the FPU's result and flag outputs, so it shows
  that the back end writes what the FPU offers in the op's WB cycle, and the
  FPU's unit test shows that the offered value belongs to that op. It leaves
  out debug mode, where the debugger writes registers, and a CSR write of
  `fflags` or `fcsr` in WB. The M005 proof at the back end's top assumes a
  model of the FPU's divide and square root handshake, which the FPU's own
  checker holds the real unit to in every simulation. The invariants of the
  FPU's iterative unit that the whole-hart proofs use as induction helpers
  have no simulator form of their own (*Formal proofs*).
- Verilator does not evaluate goto repetition, so the five sequence
  properties of the float latency checker are left out of the Verilator
  coverage runs. The simulator runs of every program and the proof check
  them.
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
  a difference, only with a cause, and in the exact cycle) are proved for
  every start only to 24 cycles. Over one whole walk they are proved for a
  test that starts in the first cycle out of reset and lasts one cycle less
  than a walk or exactly a walk (352 and 353 cycles, over 4 minutes each).
  These two runs are not part of `make formal` or CI, which took 33 minutes
  with them on a clean machine that installed its packages first. They run
  as `make formal-lockstep-walk` before a release (*Formal proofs*).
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
- `make reset-paths` fails. It times the hart reset's paths through the
  flops' clear and preset arcs with the hart block held at 1, and on the
  release 1.4.1 RTL finds 681 paths, all from the main hart and none from
  the checker hart (*Layout*, section *Hart reset paths*, gives where they
  end). The RTL blocks all of them, the TCM arbiters by their grants, but in
  the flat netlist the block is merged into deeper logic, where the timer's
  constants do not reach the paths, so the check cannot show it. The count
  depends on how synthesis falls. The check is not part of CI, `make synth`
  or `make pnr`.
- The release 1.4.1 RTL (the checker side's block behind the lockstep
  compare register) was checked by `make synth`, `make pnr`, `make lint`,
  the lockstep unit test, the lockstep proofs, planted faults and walks,
  `make formal-sva`, and the core reset and lockstep top-level programs.
  `.ci/run` was not run on it, and `make coverage`, `make mutants` and the
  full `make test-top` were not run either.
- The block of the checker side of the lockstep compare matters only in the
  cycle in which the checker hart's reset clears the compare register through
  an arc that no timing check covers. The simulators clear that register at
  the edge itself, so no test can show the block at work, and
  `ams_lockstep_checker` holds the compare to the blocked values in every
  blocked cycle instead. A fault that dropped the block would pass every
  simulation.
- At the proof sizes (a fetch queue of two packets) the timing rules do not
  hold, as *Interface*, section *Parameters*, says. The proof-size runs of
  the short-queue programs compare every commit's values with the model but
  not its cycle, and nothing bounds how late issue may be there but the
  testbench's cycle watchdog.
- A debug write dropped by a core reset may still have changed a
  general-purpose register, which the specification leaves free. No test
  looks at that register after the restart.
- The core reset programs place a corrected ECC report in the first blocked
  cycle only with loaded words, since the specification does not fix when
  fetch reports a packet that it reads ahead. The model's rule for the first
  blocked cycle is exercised by `core_reset_block_dma` (a slot due in that
  cycle) but not for an interrupt take in it while a slave ITCM write waits.
