#!/usr/bin/env python3
"""Line and branch coverage of the RTL and the cover points, from a merged
Verilator coverage file."""

import argparse
import fnmatch
import glob
import re
import sys
from collections import defaultdict

# Arms of if, else-if and case statements that Verilator counts as line points
BRANCH_ARMS = {"if", "else", "elsif", "case"}

# Cover modules live here, and their points are reported by name
COVER_FOLDER = "dv/cov/"


def rtl_file(path):
    if not path.startswith("rtl/") or not path.endswith(".sv"):
        return False
    return not path.endswith(("_checker.sv", "_bind.sv", "_pkg.sv"))


def parse_lines(spec, first):
    lines = set()
    for part in spec.split(","):
        if not part:
            continue
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(part))
    return lines or {first}


def read_points(path):
    """Points of the RTL files, summed over instances and testbenches."""
    points = defaultdict(lambda: [0, None, None])
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rsplit("'", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            if fields.get("t") not in ("line", "branch") or not rtl_file(fields.get("f", "")):
                continue
            line = int(fields["l"])
            point = (fields["f"], line, int(fields.get("n", 0)), fields.get("o", ""))
            entry = points[point]
            entry[0] += int(count)
            entry[1] = parse_lines(fields.get("S", ""), line)
            entry[2] = fields["t"] == "branch" or fields.get("o") in BRANCH_ARMS
    return points


def module_at_line(sources, name, line):
    """Module of a cover file that holds the line. Verilator renames a module
    built with other parameter values, so the page name cannot be used."""
    module = None
    for index, text in enumerate(sources.setdefault(name, read_lines(name)), 1):
        match = re.match(r"\s*module\s+(\w+)", text)
        if match:
            module = match.group(1)
        if index == line:
            return module
    return None


def read_lines(name):
    try:
        with open(name, encoding="utf-8") as source:
            return source.read().splitlines()
    except OSError:
        return []


def read_cover_points(path):
    """Cover points of the bound cover modules, summed over instances and runs.

    A cover statement is named MODULE.LABEL and a covergroup bin
    COVERGROUP.COVERPOINT.BIN (or the cross name in place of the coverpoint).
    """
    points = defaultdict(int)
    sources = {}
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rsplit("'", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            if not fields.get("f", "").startswith(COVER_FOLDER):
                continue
            if fields.get("t") == "user":
                module = module_at_line(sources, fields["f"], int(fields["l"]))
                # A point outside every module of its file cannot be named,
                # which the report turns into an error
                name = f"{module or '?'}.{fields['o']}"
            elif fields.get("t") == "covergroup":
                name = fields["h"]
            else:
                continue
            points[name] += int(count)
    return points


def expected_cover_names(listing):
    """Cover statement and covergroup names declared in the cover files."""
    statements, groups = set(), set()
    with open(listing, encoding="utf-8") as files:
        names = [line.strip() for line in files if line.strip() and not line.startswith("#")]
    for name in names:
        module = None
        with open(name, encoding="utf-8") as source:
            for text in source:
                text = text.split("//", 1)[0]
                match = re.match(r"\s*module\s+(\w+)", text)
                if match:
                    module = match.group(1)
                match = re.match(r"\s*(\w+)\s*:\s*cover\b", text)
                if match and module:
                    statements.add(f"{module}.{match.group(1)}")
                match = re.match(r"\s*covergroup\s+(\w+)", text)
                if match:
                    groups.add(match.group(1))
    return statements, groups


def read_exclusions(path, sources):
    """Entries "FILE LINES REASON", LINES being N, N-M or /text on the line/."""
    entries = []
    errors = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#") or text.startswith("cover "):
                continue
            match = re.match(r"(\S+)\s+(/[^/]+/|\d+(?:-\d+)?)\s+(.*)$", text)
            if not match or not match.group(3).strip():
                errors.append(f"{path}:{number}: needs a file, lines and a reason")
                continue
            name, where, reason = match.groups()
            if where.startswith("/"):
                needle = where[1:-1]
                lines = {index for index, source in enumerate(sources.get(name, []), 1)
                         if needle in source}
            elif "-" in where:
                low, high = where.split("-")
                lines = set(range(int(low), int(high) + 1))
            else:
                lines = {int(where)}
            if not lines:
                errors.append(f"{path}:{number}: no line of {name} holds {where}")
            entries.append((name, lines, reason, number))
    return entries, errors


def read_cover_exclusions(path):
    """Entries "cover NAME REASON", NAME a point name or a pattern of them."""
    entries = []
    errors = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text.startswith("cover "):
                continue
            match = re.match(r"cover\s+(\S+)\s+(\S.*)$", text)
            if not match:
                errors.append(f"{path}:{number}: needs a cover point and a reason")
                continue
            entries.append((match.group(1), match.group(2), number))
    return entries, errors


def cover_report(points, listing, exclusion_path):
    """Lines of the cover point section and the errors that fail the run."""
    errors = []
    statements, groups = expected_cover_names(listing)
    for name in sorted(statements - set(points)):
        errors.append(f"cover point {name} is declared but missing from the data")
    seen_groups = {name.split(".", 1)[0] for name in points if name.split(".", 1)[0] in groups}
    for name in sorted(groups - seen_groups):
        errors.append(f"covergroup {name} is declared but missing from the data")

    exclusions, exclusion_errors = read_cover_exclusions(exclusion_path)
    errors += exclusion_errors
    reasons = {}
    for pattern, reason, number in exclusions:
        matched = [name for name in points if fnmatch.fnmatchcase(name, pattern)]
        if not matched:
            errors.append(f"{exclusion_path}:{number}: no cover point matches {pattern}")
        for name in matched:
            if points[name] > 0:
                errors.append(f"{exclusion_path}:{number}: {name} is excluded but was hit")
            reasons[name] = reason

    hit = sum(1 for count in points.values() if count > 0)
    excluded = sum(1 for name, count in points.items() if count == 0 and name in reasons)
    missed = [name for name, count in points.items() if count == 0 and name not in reasons]
    lines = ["", f"Cover points: {len(points)}, {hit} hit, {excluded} excluded, {len(missed)} missed"]
    width = max((len(name) for name in points), default=0)
    for name in sorted(points):
        note = ""
        if points[name] == 0:
            note = f"  excluded: {reasons[name]}" if name in reasons else "  MISSED"
        lines.append(f"  {name:<{width}} {points[name]:>10}{note}")
    for name in sorted(missed):
        errors.append(f"cover point {name} was not hit")
    for name in sorted(points):
        if name.startswith("?."):
            errors.append(f"cover point {name} lies outside every module of its file")
    if not points:
        errors.append("no cover points in the data")
    return lines, errors


def ranges(numbers):
    numbers = sorted(numbers)
    parts = []
    start = previous = None
    for number in numbers:
        if previous is not None and number == previous + 1:
            previous = number
            continue
        if start is not None:
            parts.append(str(start) if start == previous else f"{start}-{previous}")
        start = previous = number
    if start is not None:
        parts.append(str(start) if start == previous else f"{start}-{previous}")
    return ",".join(parts)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def read_results(paths, known_path):
    known = set()
    if known_path:
        with open(known_path, encoding="utf-8") as listing:
            for text in listing:
                text = text.strip()
                if text and not text.startswith("#"):
                    known.add(text.split()[0])
    passed, failed, tolerated = [], [], []
    for path in paths:
        try:
            with open(path, encoding="utf-8") as result:
                text = result.readline().strip()
        except OSError:
            text = f"FAIL {path} (no result file)"
        if text.startswith("PASS"):
            passed.append(text)
        elif len(text.split()) > 1 and text.split()[1] in known:
            tolerated.append(text)
        else:
            failed.append(text)
    return passed, failed, tolerated


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--report", required=True)
    parser.add_argument("--known-failures")
    parser.add_argument("--results", nargs="*", default=[])
    parser.add_argument("--cover-files", required=True)
    args = parser.parse_args()

    points = read_points(args.data)
    if not points:
        print("coverage: no RTL points in " + args.data)
        return 1
    files = sorted({point[0] for point in points})
    sources = {}
    for name in files:
        with open(name, encoding="utf-8", errors="replace") as source:
            sources[name] = source.read().splitlines()

    exclusions, errors = read_exclusions(args.exclusions, sources)
    excluded = defaultdict(set)
    for name, lines, _reason, _number in exclusions:
        excluded[name] |= lines

    # Lines and branch arms of each file, after exclusions
    line_hits = defaultdict(dict)
    branches = defaultdict(dict)
    used = set()
    for (name, line, column, comment), (count, lines, is_branch) in points.items():
        for number in lines:
            if number in excluded[name]:
                used.add((name, number))
                continue
            line_hits[name][number] = line_hits[name].get(number, False) or count > 0
        if is_branch:
            if line in excluded[name]:
                used.add((name, line))
                continue
            branches[name][(line, column, comment)] = count > 0

    for name, lines, _reason, number in exclusions:
        if name not in sources:
            errors.append(f"{args.exclusions}:{number}: {name} has no coverage points")
        elif lines and not any((name, line) in used for line in lines):
            errors.append(f"{args.exclusions}:{number}: excludes no point of {name}")

    out = []
    units = defaultdict(lambda: [0, 0, 0, 0, 0])
    per_file = []
    for name in files:
        unit = name.split("/")[1]
        line_hit = sum(line_hits[name].values())
        line_total = len(line_hits[name])
        branch_hit = sum(branches[name].values())
        branch_total = len(branches[name])
        totals = units[unit]
        totals[0] += 1
        totals[1] += line_hit
        totals[2] += line_total
        totals[3] += branch_hit
        totals[4] += branch_total
        per_file.append((name, line_hit, line_total, branch_hit, branch_total))

    header = f"{'unit':<10} {'files':>5} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}"
    out.append(header)
    out.append("-" * len(header))
    grand = [0, 0, 0, 0, 0]
    for unit in sorted(units):
        totals = units[unit]
        grand = [a + b for a, b in zip(grand, totals)]
        out.append(f"{unit:<10} {totals[0]:>5} {totals[1]:>7}/{totals[2]:<7} "
                   f"{percent(totals[1], totals[2]):>6.1f} {totals[3]:>7}/{totals[4]:<7} "
                   f"{percent(totals[3], totals[4]):>6.1f}")
    out.append("-" * len(header))
    line_percent = percent(grand[1], grand[2])
    branch_percent = percent(grand[3], grand[4])
    out.append(f"{'total':<10} {grand[0]:>5} {grand[1]:>7}/{grand[2]:<7} {line_percent:>6.1f} "
               f"{grand[3]:>7}/{grand[4]:<7} {branch_percent:>6.1f}")
    # Files that only hold continuous assignments and instances have no points
    silent = sorted(name for name in glob.glob("rtl/**/*.sv", recursive=True)
                    if rtl_file(name) and name not in sources)
    if silent:
        out.append("no line or branch points in " + ", ".join(silent))
    excluded_lines = sum(len(lines) for lines in excluded.values())
    out.append(f"{len(exclusions)} exclusions over {excluded_lines} lines, "
               f"listed in {args.exclusions}")

    # Least covered files, with the lines and arms never reached
    out.append("")
    out.append("Least covered files")
    ordered = sorted(per_file, key=lambda item: (item[1] - item[2]) + (item[3] - item[4]))
    for name, line_hit, line_total, branch_hit, branch_total in ordered[:12]:
        if line_hit == line_total and branch_hit == branch_total:
            break
        out.append(f"  {name}: lines {percent(line_hit, line_total):.1f}% "
                   f"({line_total - line_hit} missed), branches "
                   f"{percent(branch_hit, branch_total):.1f}% ({branch_total - branch_hit} missed)")

    detail = ["", "Lines and branch arms never reached"]
    for name in files:
        missed_lines = [n for n, hit in line_hits[name].items() if not hit]
        missed_arms = sorted((line, comment) for (line, _column, comment), hit
                             in branches[name].items() if not hit)
        if not missed_lines and not missed_arms:
            continue
        detail.append(f"  {name}")
        if missed_lines:
            detail.append(f"    lines {ranges(missed_lines)}")
        if missed_arms:
            detail.append("    arms " + ", ".join(f"{line} {comment}" for line, comment in missed_arms))

    passed, failed, tolerated = read_results(args.results, args.known_failures)
    runs = ["", f"Runs: {len(passed)} passed, {len(failed)} failed, "
                f"{len(tolerated)} known failures"]
    runs += [f"  {text}" for text in failed + tolerated]

    cover_lines, cover_errors = cover_report(read_cover_points(args.data), args.cover_files,
                                             args.exclusions)

    verdict = []
    if line_percent < args.minimum:
        verdict.append(f"line coverage {line_percent:.1f}% is below {args.minimum:g}%")
    if branch_percent < args.minimum:
        verdict.append(f"branch coverage {branch_percent:.1f}% is below {args.minimum:g}%")
    if failed:
        verdict.append(f"{len(failed)} runs failed")
    verdict += errors
    verdict += cover_errors

    with open(args.report, "w", encoding="utf-8") as report:
        report.write("\n".join(out + runs + cover_lines + detail) + "\n")
        for text in verdict:
            report.write(f"coverage: {text}\n")
    print("\n".join(out + runs + [line for line in cover_lines
                                    if not line.startswith("  ") or not line.rstrip()[-1].isdigit()]))
    print(f"Uncovered lines and arms: {args.report}")
    for text in verdict:
        print(f"coverage: {text}")
    return 1 if verdict else 0


if __name__ == "__main__":
    sys.exit(main())
