#!/usr/bin/env python3
# ============================================================================
# ci.py
# Runs lint, test, elab and mutants, prints one tally
# ============================================================================

import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TALLY = re.compile(r"^(\d+) passed, (\d+) failed$")


def run(target):
    print(f"==== make {target}", flush=True)
    proc = subprocess.run(["make", "-C", str(ROOT), target], stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True)
    print(proc.stdout, flush=True)
    return proc.returncode, proc.stdout


def main():
    passed = failed = 0
    for target in ("lint", "elab"):
        code, _ = run(target)
        if code == 0:
            passed += 1
        else:
            failed += 1
            print(f"FAIL   make {target}")
    for target in ("test", "mutants"):
        code, out = run(target)
        counts = [TALLY.match(line.strip()) for line in out.splitlines()]
        counts = [m for m in counts if m]
        if not counts:
            failed += 1
            print(f"FAIL   make {target} printed no tally")
            continue
        passed += int(counts[-1].group(1))
        failed += int(counts[-1].group(2))
        if code != 0 and int(counts[-1].group(2)) == 0:
            failed += 1
            print(f"FAIL   make {target} exited {code}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
