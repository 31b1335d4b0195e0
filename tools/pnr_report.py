#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def metrics(path):
    if not path.is_file():
        raise Missing(f"{path}: no such report")
    return json.loads(path.read_text())


def metric(values, key, path):
    if key not in values:
        raise Missing(f"{path}: no {key}")
    return values[key]


def signoff(path):
    """Worst slack by corner and delay, and the unrouted net count, from the sign-off hook."""
    if not path.is_file():
        raise Missing(f"{path}: no such report")
    slacks = {}
    unrouted = None
    section = None
    for line in path.read_text().splitlines():
        if match := re.fullmatch(r"SLACK (\w+) (max|min)", line):
            section = match.groups()
            slacks[section] = None
        elif match := re.fullmatch(r"UNROUTED (\d+)", line):
            unrouted = int(match.group(1))
        elif match := re.search(r"(-?\d+\.\d+) \((MET|VIOLATED)\)$", line):
            if section is None:
                raise Missing(f"{path}: slack outside a section: {line}")
            slack = float(match.group(1))
            slacks[section] = slack if slacks[section] is None else min(slacks[section], slack)
    for corner in CORNERS:
        for delay in ("max", "min"):
            if slacks.get((corner, delay)) is None:
                raise Missing(f"{path}: no {delay} slack at corner {corner}")
    if unrouted is None:
        raise Missing(f"{path}: no unrouted net count")
    return slacks, unrouted


def report(run):
    design = run.name
    logs = run / "logs" / PLATFORM / design / "base"
    reports = run / "reports" / PLATFORM / design / "base"
    final_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    final = metrics(final_path)
    route = metrics(route_path)
    slacks, unrouted = signoff(reports / "6_signoff.rpt")
    drc = metric(route, "detailedroute__route__drc_errors", route_path)

    print(f"{design}")
    print(f"  cells        {metric(final, 'finish__design__instance__count__stdcell', final_path):>12}")
    print(f"  macros       {metric(final, 'finish__design__instance__count__macros', final_path):>12}")
    print(f"  area         {metric(final, 'finish__design__instance__area', final_path):>12.1f} um2")
    print(f"  utilisation  {100 * metric(final, 'finish__design__instance__utilization', final_path):>12.1f} %")
    for corner in CORNERS:
        print(f"  {corner} setup     {slacks[(corner, 'max')]:>12.2f} ps")
        print(f"  {corner} hold      {slacks[(corner, 'min')]:>12.2f} ps")
    print(f"  DRC          {drc:>12}")
    print(f"  unrouted     {unrouted:>12}")

    misses = [f"{corner} {name} slack {slacks[(corner, delay)]:.2f} ps"
              for corner in CORNERS for delay, name in (("max", "setup"), ("min", "hold"))
              if slacks[(corner, delay)] < 0]
    if drc != 0:
        misses.append(f"{drc} router DRC violations")
    if unrouted != 0:
        misses.append(f"{unrouted} unrouted nets")
    return [f"{design}: {miss}" for miss in misses]


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: pnr_report.py RUN_FOLDER..")
    misses = []
    for run in sys.argv[1:]:
        try:
            misses += report(Path(run))
        except (Missing, json.JSONDecodeError) as error:
            misses.append(f"{Path(run).name}: {error}")
    for miss in misses:
        print(f"FAIL {miss}")
    sys.exit(1 if misses else 0)


if __name__ == "__main__":
    main()
