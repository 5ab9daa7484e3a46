#!/usr/bin/env python3
# ============================================================================
# ci.py
# Runs every CI target in parallel with one tally
# ============================================================================

import argparse
import os
import re
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TALLY = re.compile(r"^(\d+) passed, (\d+) failed$")
PRINT = threading.Lock()

# ----------------------------------------------------------------------------
# Plan
# ----------------------------------------------------------------------------

# lint, elab, test and mutants start at once, those that need the Python
# packages as soon as they are installed. Simulators run at a lower priority
# than the builds they wait for. The proofs and the coverage run take the
# cores that lint and elab leave, coverage below test and mutants.
# Lint and elab keep the priority of the builds, because formal and coverage
# wait for them. At nice 5 beside the compilers of test and mutants, each of
# their single-threaded passes gets about a tenth of a core.
#  target        nice  added for simulators  needs packages  waits for
PLAN = [
    ("test",         0,     5,                   True,           ()),
    ("mutants",      0,     5,                   True,           ()),
    ("elab",         0,     0,                   False,          ()),
    ("lint",         0,     0,                   False,          ()),
    ("formal",       0,     0,                   False,          ("lint", "elab")),
    ("coverage",     5,     5,                   True,           ("lint", "elab")),
]

# targets that print no tally count as one check each
PASS_FAIL = {"lint", "elab"}


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------

class Target:
    def __init__(self, name, nice, sim_nice, packages, after):
        self.name = name
        self.nice = nice
        self.sim_nice = sim_nice
        self.packages = packages
        self.after = after
        self.done = threading.Event()
        self.code = None
        self.output = ""
        self.start = self.end = self.cpu = 0.0


def say(line):
    with PRINT:
        print(line, flush=True)


class Packages:
    """Installs the pinned Python packages into the virtual environment."""

    def __init__(self, venv):
        self.venv = ROOT / venv
        self.python = self.venv / "bin" / "python"
        self.ready = threading.Event()
        self.ok = False
        self.output = ""

    def install(self):
        start = time.monotonic()
        steps = [[sys.executable, "-m", "venv", str(self.venv)],
                 [str(self.python), "-m", "pip", "install", "-q", "--no-compile", "-r",
                  str(ROOT / "dv" / "requirements.txt")]]
        for step in steps:
            proc = subprocess.run(step, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                  text=True)
            self.output += proc.stdout
            if proc.returncode != 0:
                break
        else:
            self.ok = True
        say(f"---- packages installed in {time.monotonic() - start:.0f} s"
            if self.ok else "---- package installation failed")
        self.ready.set()


def run(target, origin, packages, targets):
    try:
        start(target, origin, packages, targets)
    finally:
        target.done.set()


def start(target, origin, packages, targets):
    python = sys.executable
    for other in targets:
        if other.name in target.after:
            other.done.wait()
    if target.packages:
        packages.ready.wait()
        if not packages.ok:
            target.code = 1
            target.output = packages.output
            return
        python = str(packages.python)
    target.start = time.monotonic() - origin
    say(f"---- make {target.name} starts at {target.start:.0f} s")
    try:
        env = dict(os.environ, OFG_SIM_NICE=str(target.sim_nice))
        proc = subprocess.Popen(["nice", "-n", str(target.nice), "make", "-C", str(ROOT),
                                 target.name, f"PYTHON={python}"], env=env,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        target.output = proc.stdout.read()

        # wait4 gives the processor time of the whole target, which a loaded
        # machine does not inflate the way it does wall time
        _, status, usage = os.wait4(proc.pid, 0)
        proc.returncode = target.code = os.waitstatus_to_exitcode(status)
        target.cpu = usage.ru_utime + usage.ru_stime
    except OSError as error:
        target.code = 1
        target.output = f"{error}\n"
    target.end = time.monotonic() - origin
    say(f"---- make {target.name} ends at {target.end:.0f} s")


def tally(target):
    """Passed and failed checks of one target."""
    if target.name in PASS_FAIL:
        if target.code == 0:
            return 1, 0
        print(f"FAIL   make {target.name}")
        return 0, 1
    counts = [TALLY.match(line.strip()) for line in target.output.splitlines()]
    counts = [m for m in counts if m]
    if not counts:
        print(f"FAIL   make {target.name} printed no tally")
        return 0, 1
    passed, failed = int(counts[-1].group(1)), int(counts[-1].group(2))
    if target.code != 0 and failed == 0:
        print(f"FAIL   make {target.name} exited {target.code}")
        failed += 1
    return passed, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--venv", default="build/venv")
    args = parser.parse_args()

    origin = time.monotonic()
    packages = Packages(args.venv)
    targets = [Target(*row) for row in PLAN]
    threads = [threading.Thread(target=packages.install)]
    threads += [threading.Thread(target=run, args=(target, origin, packages, targets))
                for target in targets]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    passed = failed = 0
    for target in targets:
        print(f"==== make {target.name} ({target.start:.0f} s to {target.end:.0f} s, "
              f"processor {target.cpu:.0f} s)", flush=True)
        print(target.output, flush=True)
        more, less = tally(target)
        passed += more
        failed += less
    cpu = sum(target.cpu for target in targets)
    print(f"wall {time.monotonic() - origin:.0f} s, processor {cpu:.0f} s, "
          f"load {' '.join(f'{x:.1f}' for x in os.getloadavg())}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
