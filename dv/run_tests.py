#!/usr/bin/env python3
# ============================================================================
# run_tests.py
# Builds and runs every test suite, prints the tally
# ============================================================================

import argparse
import ast
import heapq
import itertools
import json
import os
import resource
import shutil
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from suites import COCOTB_SUITES, PYTEST_SUITES, ROOT  # noqa: E402

# Every build takes the macro path of the RAM wrappers, as synthesis does, with
# the macro models of rtl/ofg_macros_tb.f. The models give no read data after
# a cycle without a read, so a stale word fails here.
VERILATOR_ARGS = [
    "-DOFG_SYN_MACROS",
    "--assert",
    "-Wno-fatal",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-O2",
]
SEED = 20261220
VERILATOR_SEED = SEED % 100000

# --coverage adds line, branch and cover-property points to every build, and
# each test writes its own data file under its suite's build folder
COVERAGE = False
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
BUILD_JOBS = os.cpu_count() or 4

# Verilation of the top level is the longest step ahead of its first test, and
# Verilator runs some of its passes on several threads.
VERILATE_JOBS = 4

# Verilator compiles its precompiled header first, and ccache reuses the objects
# built on it only with this sloppiness.
CCACHE_SLOPPINESS = "pch_defines,time_macros,include_file_mtime,include_file_ctime"

# expected seconds of a test that no earlier run has timed
UNTIMED_SECONDS = 60.0

# Simulators run below the builds in priority. A build is one long thread that
# every simulator of its suite waits for, so it must not share its core evenly
# with the simulators of other suites.
SIM_NICE = int(os.environ.get("OFG_SIM_NICE", "5"))

# The time-out of a test limits its processor time, which a loaded machine or a
# low priority does not stretch. Wall time is limited only as a guard against a
# simulator that waits without running.
WALL_FACTOR = 8


def limits(seconds):
    def apply():
        os.nice(SIM_NICE)
        resource.setrlimit(resource.RLIMIT_CPU, (seconds, seconds + 10))
    return apply


# ----------------------------------------------------------------------------
# Sources and results
# ----------------------------------------------------------------------------

def read_filelist(path):
    files = []
    for line in (ROOT / path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            files += read_filelist(line[3:].strip())
        else:
            files.append(str(ROOT / line))
    return files


def known_issues():
    table = {}
    path = ROOT / "dv" / "known_issues.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                test, _, reason = line.partition(" ")
                table[test] = reason.strip()
    return table


def junit_results(xml_path, suite, expected=()):
    results = []
    if not xml_path.exists():
        return [(f"{suite}::<results>", False,
                 "no results file, simulator stopped or ran out of processor time")]
    tree = ET.parse(xml_path)
    for case in tree.iter("testcase"):
        name = f"{suite}::{case.get('name')}"
        failed = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped") is not None
        # A skipped test is a test that did not run, so it counts as failed.
        results.append((name, not (failed or skipped), "skipped" if skipped else ""))

    # a simulator that stops early leaves the later tests out of its results
    reported = {name for name, _, _ in results}
    results += [(f"{suite}::{case}", False, "no result, simulator stopped")
                for case in expected if f"{suite}::{case}" not in reported]
    if not results:
        results.append((f"{suite}::<results>", False, "no test ran"))
    return results


def test_names(path):
    """Names of the cocotb tests of one module, in file order."""
    names = []
    for node in ast.parse(path.read_text()).body:
        if isinstance(node, ast.AsyncFunctionDef) and any(
                "cocotb.test" in ast.unparse(decorator) for decorator in node.decorator_list):
            names.append(node.name)
    return names


# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------

def build(suite, sources, build_dir, log, cwd=None):
    """Verilator build in the form the cocotb runner expects.

    The runner's own build makes every signal public, which stops Verilator
    from optimizing the full design, so the top level only exposes its ports.
    Sources and include folders are given relative to cwd, so the generated C++
    names no clone path and ccache serves it to every clone.
    """
    cwd = Path(cwd or os.getcwd()).resolve()
    share = subprocess.run([sys.executable, "-m", "cocotb_tools.config", "--share"],
                           stdout=subprocess.PIPE, text=True, check=True).stdout.strip()
    libs = subprocess.run([sys.executable, "-m", "cocotb_tools.config", "--lib-dir"],
                          stdout=subprocess.PIPE, text=True, check=True).stdout.strip()
    public = ["--public-depth", "1"] if suite.get("ports_only") else ["--public-flat-rw"]
    build_dir.mkdir(parents=True, exist_ok=True)
    toplevel = suite["toplevel"]
    coverage = []
    if COVERAGE:
        coverage = COVERAGE_ARGS + [str(ROOT / path) for path in suite.get("cover_files", [])]
        shutil.rmtree(build_dir / "coverage", ignore_errors=True)
        (build_dir / "coverage").mkdir()
    include = os.path.relpath(ROOT / "rtl" / "include", cwd)
    sources = [path if path.endswith(".a") else os.path.relpath(path, cwd) for path in sources]
    coverage = [path if path.startswith("-") else os.path.relpath(path, cwd) for path in coverage]
    cmd = (["verilator", "-cc", "--exe", "-Mdir", str(build_dir), "--top-module", toplevel,
            "--verilate-jobs", str(VERILATE_JOBS),
            "--vpi", "--prefix", "Vtop", "-o", toplevel, "--timescale", "1ns/1ps",
            "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator"]
           + public + VERILATOR_ARGS + [f"-I{include}"]
           + [f"-G{k}={v}" for k, v in suite["parameters"].items()]
           + [f"{share}/lib/verilator/verilator.cpp"] + sources + coverage)

    # The base folder turns the clone's own paths on the compiler command line
    # into relative ones, so a fresh clone still hits the cache.
    env = dict(os.environ)
    env.setdefault("CCACHE_SLOPPINESS", CCACHE_SLOPPINESS)
    env.setdefault("CCACHE_BASEDIR", str(ROOT))
    objcache = ["OBJCACHE=ccache"] if shutil.which("ccache") else []
    with open(log, "w") as out:
        subprocess.run(cmd, cwd=cwd, env=env, stdout=out, stderr=subprocess.STDOUT, check=True)
        subprocess.run(["make", "-j", str(BUILD_JOBS), "-C", str(build_dir), "-f", "Vtop.mk"]
                       + objcache, env=env, stdout=out, stderr=subprocess.STDOUT, check=True)


# ----------------------------------------------------------------------------
# One simulator run
# ----------------------------------------------------------------------------

def run_module(suite, module, build_dir, build_root, test_dir, timeout, testcase=None):
    name = suite["name"]
    label = f"{module}.{testcase}" if testcase else module
    xml = build_dir / f"results_{label}.xml"
    xml.unlink(missing_ok=True)
    env = dict(os.environ)
    env["PYTHONPATH"] = os.pathsep.join(
        [str(test_dir), str(ROOT / "dv"), str(ROOT / "dv" / "model"), env.get("PYTHONPATH", "")]
    )
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{VERILATOR_SEED}"]
    if COVERAGE:
        plusargs.append(f"+verilator+coverage+file+{build_dir / 'coverage' / label}.dat")
    cmd = [
        sys.executable, "-c",
        "from cocotb_tools.runner import get_runner; "
        "r = get_runner('verilator'); "
        f"r.test(test_module={module!r}, testcase={testcase!r}, "
        f"hdl_toplevel={suite['toplevel']!r}, "
        f"hdl_toplevel_lang='verilog', build_dir={str(build_dir)!r}, "
        f"test_dir={str(test_dir)!r}, results_xml={str(xml)!r}, seed={SEED}, "
        f"timescale=('1ns', '1ps'), "
        f"plusargs={plusargs!r})",
    ]
    try:
        with open(build_root / f"{name}.{label}.log", "w") as out:
            subprocess.run(cmd, env=env, stdout=out, stderr=subprocess.STDOUT,
                           timeout=timeout * WALL_FACTOR, check=False,
                           preexec_fn=limits(timeout))
    except subprocess.TimeoutExpired:
        return [(f"{name}.{label}::<timeout>", False, "wall-clock time-out")]
    expected = [testcase] if testcase else test_names(test_dir / f"{module}.py")
    return junit_results(xml, f"{name}.{module}", expected)


def run_pytest(suite, build_root, timeout):
    name = suite["name"]
    xml = build_root / f"pytest_{name}.xml"
    xml.unlink(missing_ok=True)
    cmd = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
           f"--junitxml={xml}", str(ROOT / suite["path"])]
    env = dict(os.environ)
    env["PYTHONPATH"] = os.pathsep.join([str(ROOT / "dv"), str(ROOT / "dv" / "model"),
                                         env.get("PYTHONPATH", "")])
    try:
        with open(build_root / f"pytest_{name}.log", "w") as out:
            subprocess.run(cmd, cwd=ROOT, env=env, stdout=out, stderr=subprocess.STDOUT,
                           timeout=timeout * WALL_FACTOR, check=False,
                           preexec_fn=limits(timeout))
    except subprocess.TimeoutExpired:
        return [(f"{name}::<timeout>", False, "wall-clock time-out")]
    return junit_results(xml, name)


# ----------------------------------------------------------------------------
# Scheduling
# ----------------------------------------------------------------------------

class Durations:
    """Seconds each job took in earlier runs, kept in a JSON file."""

    def __init__(self, path):
        self.path = Path(path)
        self.table = {}
        self.lock = threading.Lock()
        if self.path.exists():
            try:
                self.table = json.loads(self.path.read_text())
            except ValueError:
                self.table = {}

    def expected(self, key):
        return self.table.get(key, UNTIMED_SECONDS)

    def record(self, key, seconds):
        with self.lock:
            self.table[key] = round(seconds, 1)

    def save(self):
        self.path.parent.mkdir(parents=True, exist_ok=True)
        with self.lock:
            partial = self.path.with_suffix(f".{os.getpid()}")
            partial.write_text(json.dumps(self.table, indent=1, sort_keys=True) + "\n")
            partial.replace(self.path)


class Queue:
    """Test jobs run on a fixed number of workers, the longest expected first."""

    def __init__(self, workers):
        self.heap = []
        self.order = itertools.count()
        self.open = 0
        self.cond = threading.Condition()
        self.threads = [threading.Thread(target=self.work, daemon=True) for _ in range(workers)]

    def start(self):
        for thread in self.threads:
            thread.start()

    def producer(self):
        with self.cond:
            self.open += 1

    def producer_done(self):
        with self.cond:
            self.open -= 1
            self.cond.notify_all()

    def put(self, seconds, job):
        with self.cond:
            heapq.heappush(self.heap, (-seconds, next(self.order), job))
            self.cond.notify()

    def work(self):
        while True:
            with self.cond:
                while not self.heap and self.open:
                    self.cond.wait()
                if not self.heap:
                    return
                _, _, job = heapq.heappop(self.heap)
            job()

    def join(self):
        for thread in self.threads:
            thread.join()


class Session:
    def __init__(self, build_root, timeout, jobs, durations):
        self.build_root = build_root
        self.timeout = timeout
        self.durations = durations
        self.queue = Queue(jobs)
        self.results = []
        self.lock = threading.Lock()

    def add(self, results):
        with self.lock:
            self.results += results

    def submit(self, key, task):
        def job():
            start = time.monotonic()
            try:
                self.add(task())
            except Exception as error:  # a job that crashes fails
                self.add([(key, False, f"crashed: {error!r}")])
            self.durations.record(key, time.monotonic() - start)
        self.queue.put(self.durations.expected(key), job)

    def pytest_suite(self, suite):
        self.submit(f"{suite['name']}::<suite>",
                    lambda: run_pytest(suite, self.build_root, self.timeout))

    def cocotb_suite(self, suite, only_module):
        """Builds the suite on its own thread, then queues one job per test."""
        name = suite["name"]
        test_dir = ROOT / suite["test_dir"]
        modules = suite["modules"] or sorted(p.stem for p in test_dir.glob("test_*.py"))
        if only_module:
            modules = [m for m in modules if m == only_module]
        if not modules:
            self.add([(f"{name}::<modules>", False, "no test module")])
            return
        build_dir = self.build_root / name
        log = self.build_root / f"{name}.log"
        start = time.monotonic()
        try:
            sources = []
            for filelist in suite["filelists"]:
                sources += read_filelist(filelist)
            build(suite, sources, build_dir, log, cwd=ROOT)
        except Exception as error:  # a build that fails fails every test in it
            self.add([(f"{name}::<build>", False, f"build failed: {error}")])
            return
        self.durations.record(f"{name}::<build>", time.monotonic() - start)

        # one job per test
        for module in modules:
            cases = test_names(test_dir / f"{module}.py") or [None]
            for case in cases:
                key = f"{name}.{module}::{case}" if case else f"{name}.{module}"
                self.submit(key, lambda module=module, case=case: run_module(
                    suite, module, build_dir, self.build_root, test_dir, self.timeout, case))

    def run(self, pytest_suites, cocotb_suites, only_module):
        builders = []
        for suite in cocotb_suites:
            self.queue.producer()
            thread = threading.Thread(target=self.build_then_queue, args=(suite, only_module),
                                      daemon=True)
            builders.append(thread)
        for suite in pytest_suites:
            self.pytest_suite(suite)
        for thread in builders:
            thread.start()
        self.queue.start()
        self.queue.join()
        return self.results

    def build_then_queue(self, suite, only_module):
        try:
            self.cocotb_suite(suite, only_module)
        except Exception as error:  # a suite that cannot queue its tests fails
            self.add([(f"{suite['name']}::<suite>", False, f"crashed: {error!r}")])
        finally:
            self.queue.producer_done()


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    names = [s["name"] for s in PYTEST_SUITES + COCOTB_SUITES]
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("--only", nargs="+", choices=names, default=None)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 4)
    parser.add_argument("--timeout", type=int, default=900, help="processor seconds per test")
    parser.add_argument("--module", default=None)
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--verilator-seed", type=int, default=SEED % 100000,
                        help="seed of the random initial values, for simulator start checks")
    args = parser.parse_args()

    global COVERAGE, VERILATOR_SEED
    COVERAGE = args.coverage
    VERILATOR_SEED = args.verilator_seed

    build_root = Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)

    # CI keeps the times outside the clone, so the next run orders by them
    times = os.environ.get("OFG_TIMES")
    durations = Durations(Path(times) / f"{build_root.name}-durations.json" if times
                          else build_root / "durations.json")

    pytest_suites = [s for s in PYTEST_SUITES if args.only is None or s["name"] in args.only]
    cocotb_suites = [s for s in COCOTB_SUITES if args.only is None or s["name"] in args.only]
    start = time.monotonic()
    session = Session(build_root, args.timeout, args.jobs, durations)
    results = session.run(pytest_suites, cocotb_suites, args.module)
    durations.save()

    listed = known_issues()
    passed = failed = known = 0
    for test, ok, note in sorted(results):
        if ok:
            passed += 1
            state = "PASS"
        elif test in listed:
            known += 1
            state = "KNOWN"
            note = listed[test]
        else:
            failed += 1
            state = "FAIL"
        print(f"{state:6} {test} {note}".rstrip())
    if known:
        print(f"{known} failing tests are listed as known issues")
    builds = [f"{s['name']} {durations.table.get(s['name'] + '::<build>', 0):.0f} s"
              for s in cocotb_suites]
    print(f"builds: {', '.join(builds)}; wall {time.monotonic() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
