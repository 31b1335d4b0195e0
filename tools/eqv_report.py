#!/usr/bin/env python3
"""Table of the eqcheck jobs of make eqv; exits 1 unless every job proved its unit."""
import json
import sys
from pathlib import Path

VERDICTS = {0: "proved", 1: "not equivalent", 2: "no answer", 3: "netlist refused",
            4: "job refused", 5: "tool could not run",
            6: "inputs missing", 124: "stopped past its budget"}


def read_unit(folder):
    status = folder / "status"
    if not status.is_file():
        return None, "not run", "-", "-", "-"
    lines = status.read_text().splitlines()
    words = lines[0].split() if lines else []
    if len(words) < 2 or words[0] != "exit" or not words[1].isdigit():
        return None, "unread status: " + " ".join(words), "-", "-", "-"
    code = int(words[1])
    verdict = VERDICTS.get(code, f"exit {code}")
    reason = folder / "reason"
    if reason.is_file():
        verdict += ": " + reason.read_text().strip()
    for line in lines[1:]:
        extra = line.split()
        if len(extra) == 2 and extra[0] == "inputs":
            continue
        return None, verdict + ", unread status line: " + line, "-", "-", "-"
    wall = f"{float(words[2]):.0f}" if len(words) > 2 else "-"
    peak = f"{int(words[3]) / 1048576:.1f}" if len(words) > 3 else "-"
    hints = "-"
    report = folder / "report.json"
    if code == 0 and not report.is_file():
        return None, verdict + ", no report", wall, peak, hints
    if report.is_file():
        try:
            data = json.loads(report.read_text())
        except ValueError:
            return None, verdict + ", report unread", wall, peak, hints
        if data.get("exit_code") != int(words[1]):
            return None, verdict + ", report disagrees", wall, peak, hints
        # Every job runs under the control rule
        if code == 0 and (data.get("mode") or {}).get("control_rule") is not True:
            return None, verdict + " without the control rule", wall, peak, hints
        text = str(data.get("hints", ""))
        hints = "none" if text in ("", "none") else "left out" if "left out" in text or "ran short" in text else "used"
        resources = data.get("resources") or {}
        if "wall_s" in resources:
            wall = f"{float(resources['wall_s']):.0f}"
        if "peak_rss_mb" in resources:
            measured = float(words[3]) / 1048576 if len(words) > 3 else 0.0
            peak = f"{max(measured, int(resources['peak_rss_mb']) / 1024):.1f}"
        if code != 0 and data.get("why"):
            verdict += ": " + str(data["why"])[:60]
    return code, verdict, wall, peak, hints


def main(folders):
    rows = []
    failed = 0
    for name in folders:
        folder = Path(name)
        code, verdict, wall, peak, hints = read_unit(folder)
        if code != 0:
            failed += 1
        rows.append((folder.name, verdict, wall, peak, hints))
    print(f"{'unit':<14} {'wall s':>7} {'peak GB':>8} {'ladder':>9}  result")
    for unit, verdict, wall, peak, hints in rows:
        print(f"{unit:<14} {wall:>7} {peak:>8} {hints:>9}  {verdict}")
    print(f"eqv: {len(rows) - failed} of {len(rows)} units proved")
    return 1 if failed or not rows else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
