#!/usr/bin/env python3
"""Summary of a synthesis log; a missing section or an unread line fails."""
import argparse
import re
import sys

MACRO_PATTERN = re.compile(r"^fake(ram|regfile)")

FLOW_040 = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); the clock of (\d+) ps is "
    r"(met with (-?\d+) ps to spare|missed by (\d+) ps)"
)
FLOW_046 = re.compile(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+);")
CELL_ROW = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$")
CELL_TOTAL = re.compile(r"^\s+\d+\s+[\d.]+ cells$")
PORT_ROW = re.compile(r"^\s+\d+\s+- port( bit)?s$")
ESTIMATE_PATH = re.compile(
    r"^Path from (\S+) to (\S+): starts at (-?[\d.]+), arrives at (-?[\d.]+), "
    r"is needed at (-?[\d.]+), slack (-?[\d.]+)$"
)
GROUP = re.compile(r"^GROUP (\S+) registers (\d+)$")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
MARGIN = re.compile(r"^set synthesis_margin (\d+)\s*$")
PROGRESS = re.compile(r"^Note: \[BASE-010\] ")


def fail(message):
    print(f"synth report: {message}", file=sys.stderr)
    sys.exit(1)


def read_summary(lines):
    summary = None
    latest = None
    for line in lines:
        if "[SDC-002]" in line:
            fail(f"constraint not applied: {line}")
        if "[FLOW-040]" in line:
            summary = FLOW_040.search(line) or fail(f"unread summary line: {line}")
        elif "[FLOW-046]" in line:
            latest = FLOW_046.search(line) or fail(f"unread latest-path line: {line}")
    if summary is None:
        fail("no cell and slack summary")
    if latest is None:
        fail("no latest path")
    slack = int(summary.group(6)) if summary.group(6) is not None else -int(summary.group(7))
    return summary, latest, slack


def read_margin(path):
    for line in open(path, encoding="utf-8"):
        found = MARGIN.match(line)
        if found:
            return int(found.group(1))
    fail(f"no synthesis_margin in {path}")


def read_cells(lines):
    # One flat table from its "=== top ===" header to the chip area line.
    macros = {}
    table = False
    rows = 0
    for line in lines:
        if re.match(r"^=== \S+ ===$", line):
            table = True
            continue
        if not table:
            continue
        if line.strip().startswith("Chip area"):
            break
        if line.strip() == "" or PORT_ROW.match(line) or CELL_TOTAL.match(line):
            continue
        row = CELL_ROW.match(line)
        if row is None:
            fail(f"unread cell-usage line: {line}")
        rows += 1
        if MACRO_PATTERN.match(row.group(3)):
            macros[row.group(3)] = int(row.group(1))
    if rows == 0:
        fail("no cell-usage table")
    return macros


def read_estimate(lines):
    # Only the path headers are read; the cell rows and operator tables between them are not.
    paths = []
    inside = False
    done = False
    for line in lines:
        if line == "ESTIMATE":
            inside = True
        elif line == "ESTIMATE DONE":
            done = inside
            inside = False
        elif inside and line.startswith("Path from"):
            path = ESTIMATE_PATH.match(line) or fail(f"unread estimate path: {line}")
            paths.append((path.group(1), path.group(2), float(path.group(6))))
    if not done or not paths:
        fail("no layout-estimate paths")
    return paths


def read_groups(lines):
    # Each GROUP line is followed by exactly one endpoint line.
    groups = []
    done = False
    for index, line in enumerate(lines):
        group = GROUP.match(line)
        if group:
            following = lines[index + 1] if index + 1 < len(lines) else ""
            endpoint = ENDPOINT.match(following)
            if endpoint is None:
                fail(f"unread path of group {group.group(1)}: {following}")
            groups.append((group.group(1), int(group.group(2)), float(endpoint.group(2)),
                           endpoint.group(3), endpoint.group(1)))
        elif line == "GROUPS DONE":
            done = True
    if not groups or not done:
        fail("no path groups")
    return groups


def unit_of(pin):
    found = re.match(r"^(u_[A-Za-z0-9_]+)[./]", pin)
    return found.group(1) if found else "top"


def report_chip(lines, margin):
    summary, latest, slack = read_summary(lines)
    macros = read_cells(lines)
    paths = read_estimate(lines)
    groups = read_groups(lines)

    cells, registers, area, period = summary.group(1, 2, 3, 4)
    print(f"cells           {cells}")
    print(f"registers       {registers}")
    print(f"area            {area} um2")
    print(f"clock           {period} ps, built with {margin} ps held back")
    print(f"slack           {slack + margin} ps at {period} ps (layout estimate)")
    print(f"latest path     {latest.group(1)} -> {latest.group(2)}")
    if macros:
        for name, count in sorted(macros.items()):
            print(f"macro           {name} x {count}")
    else:
        print("macro           none")
    print("units           " + " ".join(name for name, *_ in groups))
    print(f"latest register paths (layout estimate, at {period} ps):")
    for start, end, path_slack in paths:
        if start.endswith("/QN") or start.endswith("/Q"):
            if end.endswith("/D"):
                print(f"  {unit_of(end):<12} {path_slack + margin:9.1f} ps  {start} -> {end}")
    print(f"path groups by unit (ideal clocks, wires from area, before repair, at {period} ps):")
    for name, count, group_slack, start, end in groups:
        print(f"  {name:<12} {group_slack + margin:9.1f} ps  {count:7d} endpoints  {start} -> {end}")
    return 0 if slack + margin >= 0 else 2


def report_unit(lines, margin):
    summary, latest, slack = read_summary(lines)
    cells, registers, area, period = summary.group(1, 2, 3, 4)
    print(f"cells           {cells}")
    print(f"registers       {registers}")
    print(f"area            {area} um2")
    print(f"clock           {period} ps, built with {margin} ps held back")
    print(f"slack           {slack + margin} ps at {period} ps (layout estimate)")
    print(f"latest path     {latest.group(1)} -> {latest.group(2)}")
    return 0 if slack + margin >= 0 else 2


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("--unit-margin-from", metavar="SDC",
                        help="unit log: read the held-back margin from this constraint file")
    parser.add_argument("--margin-from", metavar="SDC",
                        help="chip log: read the held-back margin from this constraint file")
    args = parser.parse_args()
    lines = open(args.log, encoding="utf-8", errors="replace").read().splitlines()
    # Progress notes of a long run land between any two lines of a report.
    lines = [line for line in lines if not PROGRESS.match(line)]
    if args.unit_margin_from:
        return report_unit(lines, read_margin(args.unit_margin_from))
    return report_chip(lines, read_margin(args.margin_from) if args.margin_from else 0)


if __name__ == "__main__":
    sys.exit(main())
