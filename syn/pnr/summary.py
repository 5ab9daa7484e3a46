#!/usr/bin/env python3
# ============================================================================
# summary.py
# One row per unit from the layout reports
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
NUMBER = r"[-+]?\d+(?:\.\d+)?"
COLUMNS = ("unit", "cells", "unrouted", "drc", "wc_setup", "wc_hold", "bc_setup", "bc_hold",
           "minutes", "peak_gb", "result")
ROW = "{:<10} {:>8} {:>9} {:>5} {:>9} {:>9} {:>9} {:>9} {:>8} {:>7} {}"


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    text = path.read_text(errors="replace")
    if not text.strip():
        raise ReportError(f"empty {path}")
    return text


def last(pattern, path, what):
    """Last match of pattern in the file, every group a number."""
    matches = re.findall(pattern, read(path), re.M)
    if not matches:
        raise ReportError(f"no {what} in {path}")
    return matches[-1]


def seconds(elapsed):
    total = 0.0
    for part in elapsed.split(":"):
        total = total * 60 + float(part)
    return total


# ============================================================================
# One unit
# ============================================================================
def unit_row(out_dir, unit):
    logs = out_dir / unit / "logs" / PLATFORM / unit / "base"
    reports = out_dir / unit / "reports" / PLATFORM / unit / "base"

    cells = int(last(r"^\s*(\d+)\s+\S+\s+cells\s*$", reports / "synth_stat.txt", "cell count"))
    drc = int(last(r"Number of violations = (\d+)", logs / "5_2_route.log",
                   "router violation count"))

    report = out_dir / f"{unit}.report"
    unrouted = int(last(r"^result unrouted (\d+)$", report, "unrouted net count"))
    slack = {}
    for corner in CORNERS:
        setup, hold = last(rf"^result corner {corner} setup ({NUMBER}) hold ({NUMBER})$",
                           report, f"slack at {corner}")
        slack[corner] = (float(setup), float(hold))

    # every step of the flow ends its log with its own time and memory
    steps = [path for path in sorted(logs.glob("[0-9]_*.log")) if not path.name.endswith(".tmp.log")]
    if not any(path.name.startswith("6_report") for path in steps):
        raise ReportError(f"no final report step in {logs}")
    total = 0.0
    peak_kb = 0
    for path in steps:
        elapsed, memory = last(r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB",
                               path, "elapsed time and peak memory")
        total += seconds(elapsed)
        peak_kb = max(peak_kb, int(memory))

    met = unrouted == 0 and drc == 0 and min(min(pair) for pair in slack.values()) >= 0
    return [unit, cells, unrouted, drc,
            f"{slack['WC'][0]:+.1f}", f"{slack['WC'][1]:+.1f}",
            f"{slack['BC'][0]:+.1f}", f"{slack['BC'][1]:+.1f}",
            f"{total / 60:.0f}", f"{peak_kb / 1048576:.1f}", "PASS" if met else "FAIL"]


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir", help="output folder of syn/pnr.sh")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    out_dir = Path(args.out_dir).resolve()
    failed = 0
    print(ROW.format(*COLUMNS))
    for unit in args.units:
        try:
            row = unit_row(out_dir, unit)
        except (ReportError, ValueError) as error:
            row = [unit] + ["-"] * (len(COLUMNS) - 2) + [f"ERROR {error}"]
        failed |= row[-1] != "PASS"
        print(ROW.format(*row), flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
