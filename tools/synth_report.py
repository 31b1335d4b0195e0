#!/usr/bin/env python3
"""Summary of a whole-chip synthesis log; a missing section or an unread line fails."""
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
GROUP = re.compile(r"^GROUP (\S+) registers (\d+)$")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")


def fail(message):
    print(f"synth report: {message}", file=sys.stderr)
    sys.exit(1)


def main(path):
    lines = open(path, encoding="utf-8", errors="replace").read().splitlines()

    summary = None
    latest = None
    for line in lines:
        if "[FLOW-040]" in line:
            summary = FLOW_040.search(line) or fail(f"unread summary line: {line}")
        elif "[FLOW-046]" in line:
            latest = FLOW_046.search(line) or fail(f"unread latest-path line: {line}")
    if summary is None:
        fail("no cell and slack summary")
    if latest is None:
        fail("no latest path")

    # Cell usage: one flat table from its "=== top ===" header to the chip area line.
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

    # Path groups: each GROUP line is followed by exactly one endpoint line.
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

    cells, registers, area, period = summary.group(1, 2, 3, 4)
    slack = int(summary.group(6)) if summary.group(6) is not None else -int(summary.group(7))
    print(f"cells           {cells}")
    print(f"registers       {registers}")
    print(f"area            {area} um2")
    print(f"clock           {period} ps")
    print(f"slack (layout estimate) {slack} ps")
    print(f"latest path     {latest.group(1)} -> {latest.group(2)}")
    if macros:
        for name, count in sorted(macros.items()):
            print(f"macro           {name} x {count}")
    else:
        print("macro           none")
    print("path groups (ideal clocks, wires by fan-out, before repair):")
    for name, count, group_slack, start, end in groups:
        print(f"  {name:<12} {group_slack:9.1f} ps  {count:7d} endpoints  {start} -> {end}")
    return 0 if slack >= 0 else 2


if __name__ == "__main__":
    if len(sys.argv) != 2:
        fail("usage: synth_report.py LOG")
    sys.exit(main(sys.argv[1]))
