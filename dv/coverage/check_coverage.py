#!/usr/bin/env python3
# ============================================================================
# check_coverage.py
# Merges coverage data, checks units and cover points
# ============================================================================

import argparse
import collections
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.tsv"
# cover points in the top-level cover file and the bound checkers
POINT_FILES = [ROOT / "dv" / "coverage" / "ofg_cover.sv"] + sorted(
    (ROOT / "rtl" / "checkers").glob("*.sv"))
KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"
TARGET = 90.0
# checkers and the macro models are not design
SKIPPED = ("rtl/checkers/", "rtl/common/macros/")


def known_issues():
    table = {}
    if KNOWN_ISSUES.exists():
        for line in KNOWN_ISSUES.read_text().splitlines():
            line = line.strip()
            if line.startswith("coverage::"):
                test, _, reason = line.partition(" ")
                table[test] = reason.strip()
    return table


def relative(path):
    try:
        # sources may be named relative to the folder the build ran in
        return (ROOT / path).resolve().relative_to(ROOT).as_posix()
    except ValueError:
        return None


# ----------------------------------------------------------------------------
# Data files
# ----------------------------------------------------------------------------

def merge(data, out):
    files = sorted(str(p) for p in Path(data).glob("*/coverage/*.dat"))
    if not files:
        return None
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    info = out / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + files, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True,
                   stdout=subprocess.DEVNULL)
    return files, merged, info


def read_info(info):
    """Line and branch hits per RTL file, from the lcov tracefile."""
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    source = None
    for text in info.read_text().splitlines():
        if text.startswith("SF:"):
            source = relative(text[3:])
        elif source is None or not source.startswith("rtl/") or source.startswith(SKIPPED):
            continue
        elif text.startswith("DA:"):
            number, count = text[3:].split(",")[:2]
            line = int(number)
            lines[source][line] = max(lines[source].get(line, 0), int(count))
        elif text.startswith("BRDA:"):
            number, block, name, count = text[5:].split(",")
            key = (int(number), block, name)
            hits = 0 if count == "-" else int(count)
            branches[source][key] = max(branches[source].get(key, 0), hits)
    return lines, branches


def read_points(merged):
    """Cover property hits by label, summed over instances."""
    points = collections.Counter()
    for text in merged.read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        keys, _, count = text[3:].rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in keys.split("\x01") if "\x02" in item)
        if fields.get("t") == "user":
            points[fields.get("o", "?")] += int(count)
    return points


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------

def exclude(lines, branches):
    """Drops the excluded points and returns the exclusions that match nothing."""
    stale = []
    for row in EXCLUSIONS.read_text().splitlines():
        if not row.strip() or row.startswith("#"):
            continue
        path, text, kind, reason = (row.split("\t") + ["", "", ""])[:4]
        if not reason.strip():
            stale.append(f"{path} {text!r} has no reason")
            continue
        if kind == "file":
            if path not in lines and path not in branches:
                stale.append(f"{path} has no coverage points")
            lines.pop(path, None)
            branches.pop(path, None)
            continue
        source = (ROOT / path).read_text().splitlines() if (ROOT / path).exists() else []
        # a text of several lines joined by \n matches those lines in a row
        parts = text.split("\\n")
        numbers = set()
        for start in range(len(source) - len(parts) + 1):
            if all(part in source[start + k] for k, part in enumerate(parts)):
                numbers |= {start + k + 1 for k in range(len(parts))}
        if kind == "function":
            # a constant function is run by the compiler, never by the simulation
            for first in list(numbers):
                last = next((i for i in range(first, len(source))
                             if "endfunction" in source[i]), first)
                numbers |= set(range(first, last + 1))
        hit = False
        for number in numbers:
            if kind in ("line", "function") and number in lines.get(path, {}):
                del lines[path][number]
                hit = True
            for key in [k for k in branches.get(path, {}) if k[0] == number]:
                if kind in ("line", "function") or key[2] == kind:
                    del branches[path][key]
                    hit = True
        if not hit:
            stale.append(f"{path} {text!r} {kind} matches no coverage point")
    return stale


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, found):
    return 100.0 * hit / found if found else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="test build folder holding the suites")
    parser.add_argument("--out", required=True)
    parser.add_argument("--points", nargs="+", default=[str(path) for path in POINT_FILES])
    args = parser.parse_args()

    listed = known_issues()
    results = []
    out = Path(args.out)
    found = merge(args.data, out)
    if found is None:
        print(f"FAIL   coverage::<data> no coverage data under {args.data}")
        print("0 passed, 1 failed")
        return 1
    files, merged, info = found
    print(f"merged {len(files)} data files into {merged}")

    lines, branches = read_info(info)
    for reason in exclude(lines, branches):
        results.append(("coverage::<exclusions>", False, reason))

    # units
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    gaps = []
    for path in sorted(set(lines) | set(branches)):
        total = totals[unit_of(path)]
        total[0] += len(lines[path])
        total[1] += sum(1 for c in lines[path].values() if c)
        total[2] += len(branches[path])
        total[3] += sum(1 for c in branches[path].values() if c)
        missed = sorted({n for n, c in lines[path].items() if not c}
                        | {k[0] for k, c in branches[path].items() if not c})
        if missed:
            gaps.append(f"{path}: {', '.join(str(n) for n in missed)}")
    (out / "gaps.txt").write_text("\n".join(gaps) + "\n")
    for unit, (line_found, line_hit, branch_found, branch_hit) in sorted(totals.items()):
        line_pct = percent(line_hit, line_found)
        branch_pct = percent(branch_hit, branch_found)
        ok = line_pct >= TARGET and branch_pct >= TARGET
        note = (f"lines {line_pct:5.1f}% ({line_hit}/{line_found}), "
                f"branches {branch_pct:5.1f}% ({branch_hit}/{branch_found})")
        results.append((f"coverage::{unit}", ok, note))

    # cover points, each declared once in the points files
    points = read_points(merged)
    declared = []
    for path in args.points:
        declared += re.findall(r"^\s*(c_\w+)\s*:\s*$", Path(path).read_text(), re.M)
    for name in declared:
        hits = points.get(name)
        note = "not built" if hits is None else f"{hits} hits"
        results.append((f"coverage::{name}", bool(hits), note))

    passed = failed = known = 0
    for test, ok, note in results:
        if ok:
            passed += 1
            state = "PASS"
        elif test in listed:
            known += 1
            state = "KNOWN"
        else:
            failed += 1
            state = "FAIL"
        print(f"{state:6} {test} {note}".rstrip())
    if known:
        print(f"{known} coverage shortfalls are listed as known issues")
    print(f"uncovered lines per file: {out / 'gaps.txt'}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
