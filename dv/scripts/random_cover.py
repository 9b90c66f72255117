#!/usr/bin/env python3
"""Count what the random programs with traffic reached, from their testbench logs."""

import argparse
import os
import re
import subprocess
import sys

COMMIT = re.compile(r"^ams_tb: commit (\d+) lane \d pc ([0-9a-f]+) instr ([0-9a-f]+) .* "
                    r"trap (\d) (\d+) ([0-9a-f]+)")
HALT = re.compile(r"^ams_tb_debug: the model halts the hart in cycle \d+, cause (\d)")
DMA = re.compile(r"^ams_tb_dma: (\d+) write bursts \(\d+ beats\), (\d+) read bursts")
BUS = re.compile(r"^ams_tb: (\d+) bus accesses checked")
SLOT_WRITE = re.compile(r"csrwi 0x7c8, 1")

MRET = 0x30200073
WFI = 0x10500073
CSRW_THRESHOLD = 0xBC6 << 20 | 0x1073
CSRW_MASK = 0xFFF0707F
OP_FP = 0x53
FLOAT_OPCODES = {OP_FP, 0x43, 0x47, 0x4B, 0x4F}
FDIV_FSQRT = {0x0C, 0x2C}

# Floors for the whole set. Each is a count the set must reach, so that a
# change to the generator that loses a kind of event shows.
FLOORS = {
    "interrupt entries": 300,
    "tail chains": 20,
    "chains to a line that rose just before": 5,
    "nested entries": 10,
    "entries from U-mode": 5,
    "entries that end a wfi": 5,
    "wfi that waited": 20,
    "threshold writes": 30,
    "debug halts": 40,
    "debug steps": 20,
    "DMA bursts": 3000,
    "programs in slot mode": 8,
    "programs with ITCM DMA in reset": 4,
    "programs with ITCM writes while running": 4,
    "peripheral accesses": 200,
    "peripheral error responses": 10,
    "float instructions": 600,
    "fdiv.s and fsqrt.s": 70,
    "float instructions with a dynamic rm": 60,
    "interrupt entries behind a float op": 6,
}


def symbols(nm, elf):
    table = {}
    output = subprocess.run([nm, elf], capture_output=True, text=True, check=True).stdout
    for line in output.splitlines():
        fields = line.split()
        if len(fields) == 3:
            table[fields[2]] = int(fields[0], 16)
    return table


def count(log, elf, source, nm, totals):
    table = symbols(nm, elf)
    handlers = {address for name, address in table.items()
                if re.fullmatch(r"random_irq_\d+", name)}
    handler_first = min(handlers)
    handler_last = table["random_irq_stray"]
    trap_return = table["random_trap_return"]

    with open(source) as handle:
        text = handle.read()
    if SLOT_WRITE.search(text):
        totals["programs in slot mode"] += 1
    if "+dma_hold=" in text:
        totals["programs with ITCM DMA in reset"] += 1
    if "+dma_itcm_write=" in text:
        totals["programs with ITCM writes while running"] += 1
    rises = {}
    schedule = re.search(r"\+irq=(\S+)", text)
    for item in schedule.group(1).split(",") if schedule else []:
        cycle, number, level = (int(field) for field in item.split(":"))
        if level:
            rises.setdefault(table.get(f"random_irq_{number}"), []).append(cycle)

    depth = 0
    previous = None
    user_mode = False
    with open(log) as handle:
        for line in handle:
            match = HALT.match(line)
            if match:
                if match.group(1) == "3":
                    totals["debug halts"] += 1
                elif match.group(1) == "4":
                    totals["debug steps"] += 1
                continue
            match = DMA.match(line)
            if match:
                totals["DMA bursts"] += int(match.group(1)) + int(match.group(2))
                continue
            match = BUS.match(line)
            if match:
                totals["peripheral accesses"] += int(match.group(1))
                continue
            match = COMMIT.match(line)
            if not match:
                continue
            cycle = int(match.group(1))
            pc = int(match.group(2), 16)
            instr = int(match.group(3), 16)
            trap = match.group(4) == "1"
            cause = int(match.group(5))
            tval = int(match.group(6), 16)
            if trap and cause in (5, 7) and 0x40000000 <= tval < 0x80000000:
                totals["peripheral error responses"] += 1
            in_handler = previous is not None and handler_first <= previous[0] < handler_last
            if pc in handlers:
                totals["interrupt entries"] += 1
                if in_handler and previous[1] == MRET:
                    totals["tail chains"] += 1
                    # The line changed after the edge of C and shows from C + 2
                    shown = [c + 2 for c in rises.get(pc, []) if c + 2 <= previous[2]]
                    if shown and previous[2] - max(shown) <= 4:
                        totals["chains to a line that rose just before"] += 1
                else:
                    if depth > 0:
                        totals["nested entries"] += 1
                    elif user_mode:
                        totals["entries from U-mode"] += 1
                    depth += 1
                    if previous is not None and previous[1] == WFI:
                        totals["entries that end a wfi"] += 1
            elif in_handler and previous[1] == MRET:
                depth = max(depth - 1, 0)
            if instr == WFI and not trap and previous is not None and cycle - previous[2] > 4:
                totals["wfi that waited"] += 1
            if instr & CSRW_MASK == CSRW_THRESHOLD and not trap:
                totals["threshold writes"] += 1
            if instr & 0x7F in FLOAT_OPCODES and not trap:
                totals["float instructions"] += 1
                if instr & 0x7F == OP_FP and instr >> 25 in FDIV_FSQRT:
                    totals["fdiv.s and fsqrt.s"] += 1
                if (instr >> 12) & 7 == 7:
                    totals["float instructions with a dynamic rm"] += 1
            if pc in handlers and previous is not None and previous[1] & 0x7F in FLOAT_OPCODES:
                totals["interrupt entries behind a float op"] += 1

            # The thread enters U-mode by its own mret and leaves by ecall
            if trap and cause == 8:
                user_mode = False
            elif instr == MRET and depth == 0 and not handler_first <= pc < handler_last \
                    and pc != trap_return:
                user_mode = True
            previous = (pc, instr, cycle)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--nm", default="riscv64-unknown-elf-nm")
    parser.add_argument("--sw", required=True, help="folder with the programs and gen/")
    parser.add_argument("--run", required=True, help="folder with the testbench logs")
    parser.add_argument("programs", nargs="+")
    args = parser.parse_args()

    totals = {name: 0 for name in FLOORS}
    for name in args.programs:
        log = os.path.join(args.run, f"{name}.seed1.log")
        elf = os.path.join(args.sw, f"{name}.elf")
        source = os.path.join(args.sw, "gen", f"{name}.S")
        for path in (log, elf, source):
            if not os.path.isfile(path):
                print(f"random cover: {path} is missing")
                return 1
        count(log, elf, source, args.nm, totals)

    missed = 0
    print(f"random cover over {len(args.programs)} programs:")
    for name, floor in FLOORS.items():
        verdict = "ok" if totals[name] >= floor else "MISSED"
        missed += totals[name] < floor
        print(f"  {name:40s} {totals[name]:7d}  (at least {floor}) {verdict}")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
