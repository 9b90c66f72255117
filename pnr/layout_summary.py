#!/usr/bin/env python3
"""Figures of the unit layouts; fails on a missing report or section, a line
that does not parse, or a unit that misses a pass criterion."""
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SECTIONS = ("cells", "routing", "timing", "end")
FIGURE_LINE = re.compile(
    r"^(?:(standard_cells|hold_buffers|macros|routed_nets|unrouted_nets) (\d+)"
    r"|(standard_cell_area_um2|macro_area_um2) (-?\d+\.\d+)"
    r"|(WC|BC) (setup_ps|hold_ps) (-?\d+\.\d+))$")
DRC_LINE = re.compile(r"^(violation type:|\s+(srcs|comment|bbox|type|layer)\b)")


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
    needed = ["standard_cells", "standard_cell_area_um2", "hold_buffers", "macros", "routed_nets",
              "unrouted_nets"]
    needed += [(corner, kind) for corner in CORNERS for kind in ("setup_ps", "hold_ps")]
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


def read_equiv(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    match = re.fullmatch(r"equiv_exit (\d+)\n?", path.read_text())
    if not match:
        raise ReportError(f"{path}: does not parse")
    return int(match.group(1))


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: layout_summary.py PNR_BUILD UNIT...")
    build = Path(sys.argv[1])
    units = sys.argv[2:]
    header = ("unit", "cells", "area_um2", "hold_buffers", "macros", "routed", "unrouted", "drc",
              "WC_setup", "WC_hold", "BC_setup", "BC_hold", "equiv")
    rows = []
    failures = []
    for unit in units:
        reports = build / unit / "flow" / "reports" / "asap7" / unit / "base"
        try:
            figures = read_figures(reports / "layout_figures.rpt")
            drc = count_drc(reports / "5_route_drc.rpt")
            equiv = read_equiv(build / unit / "equiv.status")
        except ReportError as error:
            failures.append(f"{unit}: {error}")
            continue
        slacks = [figures[(corner, kind)] for corner in CORNERS for kind in ("setup_ps", "hold_ps")]
        rows.append((unit, figures["standard_cells"], f"{figures['standard_cell_area_um2']:.1f}",
                     figures["hold_buffers"], figures["macros"], figures["routed_nets"], figures["unrouted_nets"], drc,
                     *(f"{slack:.1f}" for slack in slacks), "pass" if equiv == 0 else f"exit {equiv}"))
        if figures["unrouted_nets"]:
            failures.append(f"{unit}: {figures['unrouted_nets']} unrouted nets")
        if drc:
            failures.append(f"{unit}: {drc} router DRC violations")
        for (corner, kind), slack in zip([(c, k) for c in CORNERS for k in ("setup", "hold")], slacks):
            if slack < 0:
                failures.append(f"{unit}: {corner} {kind} slack {slack:.1f} ps")
        if equiv:
            failures.append(f"{unit}: equivalence check exit {equiv}")

    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(value).rjust(width) for value, width in zip(row, widths)))
    if rows:
        cells = sum(row[1] for row in rows)
        area = sum(float(row[2]) for row in rows)
        print(f"total: {cells} standard cells, {area:.1f} um2 of standard cells, slack in ps")
    for failure in failures:
        print(f"FAIL {failure}")
    sys.exit(1 if failures or len(rows) != len(units) else 0)


if __name__ == "__main__":
    main()
