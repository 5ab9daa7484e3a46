#!/usr/bin/env python3
# ============================================================================
# run_mutants.py
# Applies each mutant to a copy, runs its test
# ============================================================================

import argparse
import concurrent.futures
import csv
import importlib.util
import json
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent

# Verilator passes left out of mutant builds. DFG numbers its temporaries across the
# whole design, so one changed line renames them in every generated file and ccache
# misses. Reorder and expand take about 40 percent of the verilation time of the top.
MUTANT_VERILATOR_ARGS = ["-fno-dfg", "-fno-reorder", "-fno-expand"]

# Verilator compiles its precompiled header first, and ccache reuses the objects built
# on it only with this sloppiness.
CCACHE_SLOPPINESS = "pch_defines,time_macros,include_file_mtime,include_file_ctime"


# ----------------------------------------------------------------------------
# Tables
# ----------------------------------------------------------------------------

def read_tsv(name):
    path = HERE / name
    if not path.exists():
        return []
    with open(path) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def enabled_units():
    units = set()
    path = HERE / "enabled.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#")[0].strip()
            if line:
                units.add(line)
    return units


def listed_issues():
    listed = {}
    path = ROOT / "dv" / "known_issues.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            if line.startswith("mutants::"):
                test, _, reason = line.partition(" ")
                listed[test.split("::", 1)[1]] = reason.strip()
    return listed


# ----------------------------------------------------------------------------
# Snapshot of the tree
# ----------------------------------------------------------------------------

def snapshot(build_root):
    """One copy of rtl and dv serves every mutant of the run."""
    tree = build_root / "tree"
    if tree.exists():
        shutil.rmtree(tree)
    for name in ("rtl", "dv"):
        shutil.copytree(ROOT / name, tree / name,
                        ignore=shutil.ignore_patterns("__pycache__", "build"))
    spec = importlib.util.spec_from_file_location("tree_run_tests", tree / "dv" / "run_tests.py")
    runner = importlib.util.module_from_spec(spec)
    sys.path.insert(0, str(tree / "dv"))
    spec.loader.exec_module(runner)
    runner.VERILATOR_ARGS = runner.VERILATOR_ARGS + MUTANT_VERILATOR_ARGS
    return tree, runner


def test_cases(runner, tree, specs):
    """A row names one or more of suite, suite.module and suite.module::case[,case]."""
    suite = None
    cases = []
    for spec in specs.split():
        found, more = spec_cases(runner, tree, spec)
        if found is None or (suite and found is not suite) or not more:
            return found, []
        suite = found
        cases += more
    return suite, cases


def spec_cases(runner, tree, spec):
    target, _, picked = spec.partition("::")
    suite_name, _, module = target.partition(".")
    suites = [s for s in runner.COCOTB_SUITES if s["name"] == suite_name]
    if not suites:
        return None, []
    suite = suites[0]
    test_dir = tree / suite["test_dir"]
    modules = [module] if module else (suite["modules"] or sorted(
        p.stem for p in test_dir.glob("test_*.py")))
    cases = []
    for name in modules:
        path = test_dir / f"{name}.py"
        names = runner.test_names(path) if path.exists() else []
        if picked:
            wanted = picked.split(",")
            if not set(wanted) <= set(names):
                return suite, []
            names = wanted
        cases += [(name, case) for case in names]
    return suite, cases


# ----------------------------------------------------------------------------
# Comparator library
# ----------------------------------------------------------------------------

# The comparator lanes are five sixths of the generated C++ of the top. They are
# verilated and compiled once per run as a library that every top-level mutant
# outside them links, so such a mutant builds in seconds. The library keeps every
# Verilator pass because the lanes set the simulation speed.
LIBRARY_MODULE = "ofg_cmp"
LIBRARY_FILELIST = "rtl/ofg_cmp_tb.f"
LIBRARY_FILES = ("rtl/cmp/", "rtl/checkers/ofg_cmp_chk.sv")


def build_library(tree, runner, build_root):
    lib_dir = build_root / "lib"
    if lib_dir.exists():
        shutil.rmtree(lib_dir)
    lib_dir.mkdir(parents=True)
    name = f"{LIBRARY_MODULE}_lib"
    sources = [os.path.relpath(path) for path in runner.read_filelist(LIBRARY_FILELIST)]
    cmd = (["verilator", "-cc", "--lib-create", name, "--top-module", LIBRARY_MODULE,
            "-Mdir", str(lib_dir), "--timescale", "1ns/1ps"]
           + [arg for arg in runner.VERILATOR_ARGS if arg not in MUTANT_VERILATOR_ARGS]
           + [f"-I{tree / 'rtl' / 'include'}"] + sources)
    objcache = ["OBJCACHE=ccache"] if shutil.which("ccache") else []
    with open(build_root / "lib.log", "w") as out:
        subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT, check=True)
        subprocess.run(["make", "-j", str(runner.BUILD_JOBS), "-C", str(lib_dir), "-f",
                        f"V{LIBRARY_MODULE}.mk"] + objcache,
                       stdout=out, stderr=subprocess.STDOUT, check=True)

    # the generated wrapper takes the library name, the top instantiates the module name
    wrapper = lib_dir / f"{LIBRARY_MODULE}.sv"
    text = (lib_dir / f"{name}.sv").read_text()
    wrapper.write_text(text.replace(f"module {name} (", f"module {LIBRARY_MODULE} (", 1))
    return [str(wrapper), str(lib_dir / f"lib{name}.a")]


def uses_library(row):
    return row["test"].startswith("top") and not row["file"].startswith(LIBRARY_FILES)


# ----------------------------------------------------------------------------
# One mutant
# ----------------------------------------------------------------------------

def apply(row, tree, work):
    lines = (tree / row["file"]).read_text().splitlines(keepends=True)

    # the drawn line may have moved, so the nearest copy of its text is taken
    hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not hits:
        return None
    drawn = int(row.get("line") or 0) - 1
    hit = min(hits, key=lambda index: abs(index - drawn))
    if row["new"] is not None:
        line = lines[hit]
        lines[hit] = line[: len(line) - len(line.lstrip())] + row["new"] + "\n"
    copy = work / row["file"]
    copy.parent.mkdir(parents=True, exist_ok=True)
    copy.write_text("".join(lines))
    return copy


def run_one(row, tree, runner, build_root, timeout, library):
    start = time.monotonic()
    work = build_root / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)

    copy = apply(row, tree, work)
    if copy is None:
        return row, False, "line gone", time.monotonic() - start
    suite, cases = test_cases(runner, tree, row["test"])
    if "cases" in row:
        cases = row["cases"]
    if suite is None or not cases:
        return row, False, f"no test {row['test']}", time.monotonic() - start

    # build
    sources = []
    for filelist in suite["filelists"]:
        sources += runner.read_filelist(filelist)
    original = str(tree / row["file"])
    if original not in sources:
        return row, False, f"{row['file']} is not built by {suite['name']}", time.monotonic() - start
    sources = [str(copy) if path == original else path for path in sources]
    if uses_library(row):
        try:
            linked = library.result()
        except Exception:
            return row, False, "comparator library does not build", time.monotonic() - start
        cut = tuple(str(tree / name) for name in LIBRARY_FILES)
        sources = [path for path in sources if not path.startswith(cut)] + linked
        start = time.monotonic()
    sources = [path if path.endswith(".a") else os.path.relpath(path) for path in sources]
    build_dir = work / suite["name"]
    try:
        runner.build(suite, sources, build_dir, work / "build.log")
    except Exception:
        return row, False, "mutant does not build, not a kill", time.monotonic() - start
    built = time.monotonic() - start

    # tests in order, the first failure ends the run
    test_dir = tree / suite["test_dir"]
    notes = []
    killed = False
    for module, case in cases:
        results = runner.run_module(suite, module, build_dir, work, test_dir, timeout, case)
        failures = [name for name, ok, _ in results if not ok]
        if any("<timeout>" in name for name in failures):
            notes.append(f"wall-clock time-out in {module}::{case}, not a kill")
        elif any("<results>" in name for name in failures):
            notes.append(f"no results from {module}::{case}, not a kill")
        elif failures:
            killed = True
            notes.append("killed by " + failures[0])
        if notes and "cases" not in row:
            break
    note = "; ".join(notes) or "survived"
    note += f" (build {built:.0f} s)"
    if not os.environ.get("OFG_KEEP_MUTANTS"):
        shutil.rmtree(build_dir, ignore_errors=True)
    return row, killed, note, time.monotonic() - start


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 4) // 2))
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--only", nargs="*", default=None, help="mutant ids")
    parser.add_argument("--all-units", action="store_true",
                        help="also run units that are not yet enabled")
    parser.add_argument("--baseline", action="store_true",
                        help="run each row's test on the unchanged copy")
    args = parser.parse_args()

    rows = read_tsv("mutants.tsv")
    units = enabled_units()
    waiting = sorted({row["unit"] for row in rows} - units)
    if waiting and not args.all_units:
        print("units whose mutants wait for their own tests to pass: " + " ".join(waiting))
    active = [row for row in rows if args.all_units or row["unit"] in units]
    if args.only:
        active = [row for row in active if row["id"] in args.only]

    waived = {row["id"]: row["reason"] for row in read_tsv("waivers.tsv")}
    if len(waived) > 2:
        print(f"FAIL   waivers: {len(waived)} waived mutants, at most 2 allowed")
    equivalent = {row["id"]: row["proof"] for row in read_tsv("equivalent.tsv")}
    listed = listed_issues()

    os.environ["CCACHE_SLOPPINESS"] = CCACHE_SLOPPINESS
    os.environ.setdefault("CCACHE_BASEDIR", str(ROOT))
    build_root = Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    tree, runner = snapshot(build_root)

    # Sources are named relative to the build folder, so the generated C++ and its
    # ccache entries do not depend on where the clone is.
    os.chdir(build_root)

    # the baseline builds each suite once on the unchanged copy and runs every row's test
    if args.baseline:
        suites = {}
        for row in active:
            name = row["test"].partition(".")[0]
            base = suites.setdefault(name, dict(row, id=f"base-{name}", new=None, cases=[]))
            for case in test_cases(runner, tree, row["test"])[1]:
                if case not in base["cases"]:
                    base["cases"].append(case)
        active = list(suites.values())

    # Unit testbench rows run while the comparator library builds. Then the rows
    # that took longest in earlier runs start first. Without times, expected
    # survivors lead, because they run every case of their tests.
    times = Path(os.environ.get("OFG_TIMES") or build_root) / "mutant-durations.json"
    try:
        durations = json.loads(times.read_text())
    except (OSError, ValueError):
        durations = {}
    survivors = set(waived) | set(equivalent) | set(listed)
    active.sort(key=lambda row: (row["test"].startswith("top"),
                                 -durations.get(row["id"], 0.0),
                                 row["id"] not in survivors, row["id"]))

    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        library = None
        if any(uses_library(row) for row in active):
            library = pool.submit(build_library, tree, runner, build_root)
        jobs = [pool.submit(run_one, row, tree, runner, build_root, args.timeout, library)
                for row in active]
        for job in concurrent.futures.as_completed(jobs):
            row, killed, note, seconds = job.result()
            durations[row["id"]] = round(seconds, 1)
            if args.baseline:
                state = "FAIL" if killed or not note.startswith("survived (") else "PASS"
                passed += state == "PASS"
                failed += state == "FAIL"
                print(f"{state:6} baseline {row['id']}: {note} ({seconds:.0f} s)", flush=True)
                continue
            if not killed and row["id"] in equivalent:
                killed = True
                note = f"{note}, proved equivalent: {equivalent[row['id']]}"
            if not killed and row["id"] in waived and len(waived) <= 2:
                killed = True
                note = f"{note}, waived: {waived[row['id']]}"
            if not killed and row["id"] in listed:
                known += 1
                print(f"KNOWN  {row['id']} {row['unit']} {row['file']}: {note}, listed: "
                      f"{listed[row['id']]} ({seconds:.0f} s)", flush=True)
                continue
            state = "PASS" if killed else "FAIL"
            passed += killed
            failed += not killed
            print(f"{state:6} {row['id']} {row['unit']} {row['file']}: {note} ({seconds:.0f} s)",
                  flush=True)

    if not (args.only or args.baseline):
        times.parent.mkdir(parents=True, exist_ok=True)
        partial = times.with_suffix(f".{os.getpid()}")
        partial.write_text(json.dumps(durations, indent=1, sort_keys=True) + "\n")
        partial.replace(times)

    failed += len(waived) > 2
    if known:
        print(f"{known} surviving mutants are listed as known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
