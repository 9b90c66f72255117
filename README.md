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
        |  ams_core                                                 |
        |                                                           |
        |  IF1 -> IF2 -> IF3 -> queue -> ID -> EX -> MEM -> WB      |
        |  BTIC   ITCM   SECDED  aligner  issue ALUs  LSU   CSRs    |
        |               lookahead         x2    mul   load  traps   |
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

Built means the RTL is in the repository and passes its own unit test where it
has one. Built as a unit means it is not yet wired into the top level.

| feature | status |
|---|---|
| shared package, top level with its final ports | built |
| reset control (system reset, core reset synchronized on both edges) | built |
| SECDED encoder, syndrome and correction | built |
| TCM arbiters, initializer, scrubber, error capture, RAM wrapper | built |
| fetch, lookahead decoder, fetch queue and aligner | built |
| RV32IMC decoder with RVC expansion | built |
| ALU, branch compare, register file | built |
| two-stage multiplier, 18-cycle divider | built |
| issue, pairing, scoreboard, release rule, trap and commit | built |
| load-store unit (TCM read-modify-write, misalignment traps) | built |
| CSR file, counters, PMP registers | built |
| BTIC (16 lockable entries, pending fills, flushes) | built |
| PMP checks on fetch and data | built as a unit |
| interrupt controller | built as a unit |
| debug, core side | not built yet |
| AXI4 master (peripheral bus) | not built yet |
| AXI4 slave (TCM access for DMA and boot) | built |

## Building and testing

Every command runs from the repository root, and outputs go to `build/`
(`BUILD_DIR` moves them).

```
make lint     # Verilator -Wall and slang, full size and the small proof sizes
make test     # unit tests and top-level programs, with assertions on
make elab     # synthesis front end: latches, loops, undriven and multiply driven nets
make ipc      # instructions per cycle of the FOC step
make qemu-check   # ISA programs on the reference model and on QEMU, commit by commit
```

CI runs `make lint`, `make elab` and `make test`. The programs need Debian's
`gcc-riscv64-unknown-elf`. QEMU (Debian's `qemu-system-riscv`) stands in for
Spike as the ISA reference, because Spike is not served by the package
registries this project reaches.

The team's tool flow (simulator, synthesis, place and route, equivalence) is
described in `tools/README.rst`, and the documents start at `doc/index.rst`.

## Measured results

Measured at commit 5323d59.

| figure | target | measured | measured by |
|---|---|---|---|
| IPC on the FOC step | at least 1.25 | 1.058 (2906 instructions in 2747 cycles over 16 steps), target missed | `make ipc` |
| branch costs (BTIC hit, miss, mispredict or jalr) | 0, 2 and 4 cycles | equal to the model on `branches.S` and `target_offsets.S` (miss, mispredict, jalr), and on `btic_loops.S` and `btic_offsets.S` (hits) | `make test`, and `make run-top PROGRAM=...` for the BTIC programs |
| `mcycle` against the reference model | equal on every program | equal on 75 of 86 top-level programs, the 11 interrupt programs fail | `make test` |
| interrupt entry | 10 cycles | not measured yet (interrupt controller not wired in) | `make test` (`irq_latency.S`) |

## Known issues

- The master port is tied off in `ams_top`. It never starts a transfer, and a
  load or store to peripheral space raises an access fault.
- Debug is tied off in `ams_top`. The hart never halts, and a register access
  request never finishes.
- The interrupt controller is not wired in. `irq_i` is ignored, the `mirq*`
  CSRs are illegal, and `wfi` retires as a no-op, so the 11 programs in
  `dv/tests/cases/irq/` fail in `make test`.
- The BTIC programs in `dv/tests/cases/btic/` are not part of `make test` yet.
- The PMP checker is not wired in. The PMP registers hold their values, but
  no access is checked against them.
- `mhpmcounter6` (slave slots used) is not driven and reads 0.
- The FOC step runs at 1.058 IPC, below the 1.25 target. Of its 2747 cycles,
  132 mispredicts or `jalr` at 4 cycles each cost about a fifth.
- The mutant table has not been drawn yet.
