#!/usr/bin/env python3
"""Run one program on the standalone model with the injections its source asks for.

A source line "tb-args: ..." may carry +double=ADDR,... (uncorrectable words,
@symbol for a symbol's address) and +hart_id=HEX, the same as for the testbench,
+slot_phase=N, the slot counter's value in cycle 0, and the interrupt schedule
+irq=CYCLE:SOURCE:LEVEL,... The interrupt controller is on, as in the design,
unless the line asks for +irq_off. The peripheral bus takes +periph_latency=N,
+periph_mem, +periph_slverr and +periph_decerr=BASE:LAST, or +periph_off. For
+slot_phase=random the program must pass at every phase, so the model runs it
16 times.
"""

import argparse
import glob
import os
import re
import subprocess
import sys


def find_source(name, hexfile):
    candidates = glob.glob(f"dv/tests/cases/*/{name}.S") + glob.glob(f"dv/tests/cases/*/{name}.c")
    candidates += glob.glob(f"dv/model/programs/{name}.S")
    candidates.append(os.path.join(os.path.dirname(hexfile), "gen", f"{name}.S"))
    for candidate in candidates:
        if os.path.isfile(candidate):
            return candidate
    return None


def symbols(nm, elf):
    table = {}
    output = subprocess.run([nm, elf], capture_output=True, text=True, check=True).stdout
    for line in output.splitlines():
        fields = line.split()
        if len(fields) == 3:
            table[fields[2]] = int(fields[0], 16)
    return table


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", required=True)
    parser.add_argument("--nm", default="riscv64-unknown-elf-nm")
    parser.add_argument("hexfile")
    args, extra = parser.parse_known_args()

    name = os.path.splitext(os.path.basename(args.hexfile))[0]
    elf = os.path.splitext(args.hexfile)[0] + ".elf"
    command = [args.model, args.hexfile] + extra
    source = find_source(name, args.hexfile)
    words = []
    if source:
        with open(source) as handle:
            for line in handle:
                match = re.search(r"tb-args:\s*(.*)", line)
                if match:
                    words += match.group(1).split()
    table = None
    phases = [None]
    if "+irq_off" not in words:
        command += ["--irq-on"]
    for word in words:
        key, _, value = word.partition("=")
        if key == "+double":
            for item in filter(None, value.split(",")):
                if item.startswith("@"):
                    table = table or symbols(args.nm, elf)
                    if item[1:] not in table:
                        print(f"{name}: symbol {item[1:]} not found", file=sys.stderr)
                        return 2
                    address = table[item[1:]]
                else:
                    address = int(item, 16)
                command += ["--uncorrectable", hex(address)]
        elif key == "+irq":
            for item in filter(None, value.split(",")):
                command += ["--irq", item]
        elif key == "+hart_id":
            command += ["--hart", hex(int(value, 16))]
        elif key == "+periph_latency":
            command += ["--bus-latency", value]
        elif key in ("+periph_mem", "+periph_slverr", "+periph_decerr"):
            command += ["--bus-" + key[len("+periph_"):], value]
        elif key == "+periph_off":
            command += ["--bus-off"]
        elif key == "+slot_phase":
            phases = range(16) if value == "random" else [int(value, 0) % 16]
    for phase in phases:
        extra_phase = [] if phase is None else ["--slot-phase", str(phase)]
        code = subprocess.run(command + extra_phase).returncode
        if code:
            if phase is not None:
                print(f"{name}: failed with the slot counter at {phase} in cycle 0",
                      file=sys.stderr)
            return code
    return 0


if __name__ == "__main__":
    sys.exit(main())
