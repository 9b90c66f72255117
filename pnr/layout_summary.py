#!/usr/bin/env python3
"""Figures of the whole chip's layout; fails on a missing report or section, a
line that does not parse, or a missed pass criterion."""
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SECTIONS = ("floorplan", "cells", "routing", "timing", "end")
# Links of the equivalence chain from the RTL to the routed netlist
EQUIV_LINKS = {
    "equiv_units": "RTL against the netlist with the units kept, unit by unit",
    "equiv_flat": "netlist with the units kept against the flat netlist",
    "equiv_gates": "flat netlist against the routed netlist",
}
FIGURE_LINE = re.compile(
    r"^(?:(standard_cells|hold_buffers|macros|routed_nets|unrouted_nets) (\d+)"
    r"|(die_width_um|die_height_um|core_area_um2|utilization_percent|standard_cell_area_um2|macro_area_um2)"
    r" (-?\d+\.\d+)"
    r"|(WC|BC) (setup_ps|hold_ps) (-?\d+\.\d+))$")
DRC_LINE = re.compile(r"^(violation type:|\s+(srcs|comment|bbox|type|layer)\b)")
NEEDED = ["die_width_um", "die_height_um", "core_area_um2", "utilization_percent", "standard_cells",
          "standard_cell_area_um2", "hold_buffers", "macros", "macro_area_um2", "routed_nets", "unrouted_nets"]


class ReportError(Exception):
    pass


def read_figures(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    figures = {}
    sections = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("section "):
            sections.append(line.split(" ", 1)[1])
            continue
        match = FIGURE_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: does not parse: {line!r}")
        if match.group(1):
            figures[match.group(1)] = int(match.group(2))
        elif match.group(3):
            figures[match.group(3)] = float(match.group(4))
        else:
            figures[(match.group(5), match.group(6))] = float(match.group(7))
    for section in SECTIONS:
        if section not in sections:
            raise ReportError(f"{path}: section {section} missing")
    needed = NEEDED + [(corner, kind) for corner in CORNERS for kind in ("setup_ps", "hold_ps")]
    for key in needed:
        if key not in figures:
            raise ReportError(f"{path}: no figure {key}")
    return figures


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            raise ReportError(f"{path}:{number}: does not parse: {line!r}")
        if line.startswith("violation type:"):
            count += 1
    return count


def read_number(path, pattern):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    match = re.fullmatch(pattern, path.read_text())
    if not match:
        raise ReportError(f"{path}: does not parse")
    return [int(group) for group in match.groups()]


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: layout_summary.py PNR_BUILD TOP")
    build = Path(sys.argv[1])
    top = sys.argv[2]
    reports = build / "flow" / "reports" / "asap7" / top / "base"
    try:
        figures = read_figures(reports / "layout_figures.rpt")
        drc = count_drc(reports / "5_route_drc.rpt")
        (wall,) = read_number(build / "layout.time", r"wall_s (\d+)\n?")
        links = {link: read_number(build / f"{link}.status", r"equiv_exit (\d+) (\d+)\n?") for link in EQUIV_LINKS}
        named_paths = reports / "named_paths.rpt"
        if not named_paths.is_file():
            raise ReportError(f"{named_paths}: missing")
    except ReportError as error:
        print(f"FAIL {error}")
        sys.exit(1)

    print(f"die {figures['die_width_um']:.1f} um x {figures['die_height_um']:.1f} um, "
          f"core {figures['core_area_um2']:.1f} um2, utilization {figures['utilization_percent']:.1f} %")
    print(f"{figures['standard_cells']} standard cells ({figures['hold_buffers']} hold buffers), "
          f"{figures['standard_cell_area_um2']:.1f} um2, {figures['macros']} macros "
          f"({figures['macro_area_um2']:.1f} um2)")
    print(f"{figures['routed_nets']} routed nets, {figures['unrouted_nets']} unrouted, {drc} router DRC violations")
    for corner in CORNERS:
        print(f"{corner}: setup slack {figures[(corner, 'setup_ps')]:.1f} ps, "
              f"hold slack {figures[(corner, 'hold_ps')]:.1f} ps")
    for line in named_paths.read_text().splitlines():
        print(f"worst path into {line}")
    print(f"layout wall time {wall} s")
    for link, (code, seconds) in links.items():
        print(f"{EQUIV_LINKS[link]}: {'proved' if code == 0 else f'exit {code}'} in {seconds} s")

    failures = []
    if figures["unrouted_nets"]:
        failures.append(f"{figures['unrouted_nets']} unrouted nets")
    if drc:
        failures.append(f"{drc} router DRC violations")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = figures[(corner, f"{kind}_ps")]
            if slack < 0:
                failures.append(f"{corner} {kind} slack {slack:.1f} ps")
    for link, (code, _) in links.items():
        if code:
            failures.append(f"equivalence, {EQUIV_LINKS[link]}, exit {code}")
    for failure in failures:
        print(f"FAIL {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
