#!/usr/bin/env python3
# ============================================================================
# run_formal.py
# Runs the SymbiYosys proofs and prints one tally
# ============================================================================

import argparse
import concurrent.futures
import os
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent

# job name (<name>.sby) and what its engine establishes, longest first so
# that the short proofs fill in behind the long ones
PROOFS = [
    ("acc_early", "unbounded, 1-induction"),
    ("fsb_mapped", "unbounded, scorr and pdr"),
    ("csr_order", "unbounded, 1-induction"),
    ("acc_csa_full", "combinational, level by level"),
    ("csr_owner", "unbounded, 1-induction"),
    ("csr_slot", "unbounded, 1-induction"),
    ("csr_urgent", "unbounded, 1-induction"),
    ("csr_cmd", "unbounded, 1-induction"),
    ("rx_fifo", "unbounded, pdr"),
    ("csr_stats", "unbounded, 2-induction"),
    ("trg_halt", "unbounded, 1-induction"),
    ("fsb_ctx", "unbounded, pdr"),
    ("trg_bucket", "unbounded, 3-induction"),
    ("log_fifo", "unbounded, pdr"),
    ("csr_fifo", "unbounded, pdr"),
    ("mdl_epoch", "unbounded, pdr"),
    ("csr_cycle", "unbounded, 1-induction"),
    ("mdl_wrap", "unbounded, 1-induction"),
    ("acc_csa", "combinational, complete"),
]


def run(build, name, timeout):
    command = ["sby", "-f", "-d", str(build / name), f"{name}.sby"]
    start = time.monotonic()
    # sby runs in its own session, so a time-out also ends its solvers
    proc = subprocess.Popen(command, cwd=HERE, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=timeout)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGTERM)
        output, _ = proc.communicate()
        code = None
    seconds = time.monotonic() - start
    (build / f"{name}.log").write_text(output)
    if code is None:
        return False, f"timed out after {timeout} s", seconds
    if code != 0:
        verdict = [line for line in output.splitlines() if "DONE" in line]
        note = verdict[-1].split("DONE", 1)[1].strip() if verdict else f"sby exited {code}"
        return False, note, seconds
    return True, "", seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=300, help="seconds per proof")
    parser.add_argument("--only", nargs="*", help="proof names")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    proofs = [p for p in PROOFS if not args.only or p[0] in args.only]

    passed = failed = 0
    if shutil.which("sby") is None:
        for name, kind in proofs:
            print(f"FAIL   {name} ({kind}): sby not found")
        print(f"0 passed, {len(proofs)} failed")
        return 1

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = {pool.submit(run, build, name, args.timeout): name for name, _ in proofs}
        results = {}
        for job in concurrent.futures.as_completed(jobs):
            results[jobs[job]] = job.result()

    for name, kind in proofs:
        ok, note, seconds = results[name]
        state = "PASS" if ok else "FAIL"
        detail = f": {note}" if note else ""
        print(f"{state:6} {name} ({kind}, {seconds:.0f} s){detail}", flush=True)
        if ok:
            passed += 1
        else:
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
