#!/usr/bin/env python3
"""Modules and registers of a gate-level netlist with kept modules."""

import re
import sys
from pathlib import Path

USAGE = """usage: netlist_modules.py list NETLIST
       netlist_modules.py extract NETLIST MODULE
       netlist_modules.py registers NETLIST TOP
       netlist_modules.py compare GOLDEN GOLDEN_TOP NETLIST NETLIST_TOP [RECORD]"""
MODULE_START = re.compile(r"^module\s+(\S+?)\s*\(")
INSTANCE = re.compile(r"^\s*(\S+)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
# Flip-flops and latches of the ASAP7 library, and the TCM macro
REGISTER_CELL = re.compile(r"^(DFF|SDF|DHL|DLL|ASYNC_DFF|fakeram)")
# Synthesis writes a kept module that came out unlike at one of its places
# as a variant, NAME$1, NAME$2 and so on
VARIANT = re.compile(r"\$\d+$")
# A register's cell is named after its RTL bit with the kind of flop added
REGISTER_KIND = re.compile(r"\$_[A-Z0-9_]+_$")


def base_name(module):
    return VARIANT.sub("", module)


def read_modules(path):
    modules = {}
    name = None
    lines = []
    for line in Path(path).read_text().splitlines():
        if name is None:
            match = MODULE_START.match(line)
            if match:
                name = match.group(1)
                lines = [line]
            continue
        lines.append(line)
        if line.startswith("endmodule"):
            modules[name] = lines
            name = None
    if name is not None:
        raise SystemExit(f"netlist_modules: {path}: module {name} has no end")
    return modules


def instances(lines):
    for line in lines[1:]:
        match = INSTANCE.match(line)
        if match and match.group(1) not in ("input", "output", "inout", "wire", "assign", "module"):
            yield match.group(1), match.group(2).lstrip("\\")


def flat_registers(modules, top, prefix=""):
    names = set()
    for cell, instance in instances(modules[top]):
        if cell in modules:
            names |= flat_registers(modules, cell, f"{prefix}{instance}.")
        elif REGISTER_CELL.match(cell):
            names.add(prefix + instance)
    return names


def extract(modules, name):
    # The module under its base name, with every kept module it places
    # under its base name too, so that each matches its black box
    lines = list(modules[name])
    lines[0] = lines[0].replace(name, base_name(name), 1)
    result = [lines[0]]
    for line in lines[1:]:
        match = INSTANCE.match(line)
        if match and match.group(1) in modules:
            line = line.replace(match.group(1), base_name(match.group(1)), 1)
        result.append(line)
    return "\n".join(result) + "\n"


def read_record(path):
    # Fate of each RTL register bit in the record of synthesis
    fates = {}
    for line in Path(path).read_text().splitlines():
        fields = line.split("\t")
        if len(fields) >= 6 and fields[1] in ("kept", "merged", "removed"):
            fates[fields[0]] = fields[1] if fields[1] != "removed" else f"removed ({fields[5]})"
    return fates


def compare(golden, golden_top, netlist, netlist_top, record=None):
    # Registers are matched by their RTL bit, since two syntheses may build
    # one bit from flops of different kinds (with or without an enable)
    golden_names = {REGISTER_KIND.sub("", name) for name in flat_registers(read_modules(golden), golden_top)}
    netlist_names = {REGISTER_KIND.sub("", name) for name in flat_registers(read_modules(netlist), netlist_top)}
    fates = read_record(record) if record else {}
    only_golden = sorted(golden_names - netlist_names)
    only_netlist = sorted(netlist_names - golden_names)
    print(f"registers: {len(golden_names)} in the golden, {len(netlist_names)} in the netlist, "
          f"{len(golden_names & netlist_names)} of them in both")
    reasons = {}
    for name in only_golden:
        reasons.setdefault(fates.get(name, "not in the record"), []).append(name)
    for fate, names in sorted(reasons.items()):
        print(f"only in the golden, {fate} in the record: {len(names)}")
    print(f"only in the netlist: {len(only_netlist)}")
    for fate, names in sorted(reasons.items()):
        for name in names:
            print(f"  golden, {fate}: {name}")
    for name in only_netlist:
        print(f"  netlist: {name}")


def main(argv):
    if len(argv) >= 3 and argv[1] == "list":
        for name in read_modules(argv[2]):
            print(name, base_name(name))
    elif len(argv) == 4 and argv[1] == "extract":
        modules = read_modules(argv[2])
        if argv[3] not in modules:
            raise SystemExit(f"netlist_modules: no module {argv[3]} in {argv[2]}")
        sys.stdout.write(extract(modules, argv[3]))
    elif len(argv) == 4 and argv[1] == "registers":
        for name in sorted(flat_registers(read_modules(argv[2]), argv[3])):
            print(name)
    elif len(argv) in (6, 7) and argv[1] == "compare":
        compare(*argv[2:])
    else:
        raise SystemExit(USAGE)


if __name__ == "__main__":
    main(sys.argv)
