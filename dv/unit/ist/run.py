#!/usr/bin/env python3
# ============================================================================
# run.py
# Builds and runs the instrument state unit testbench
# ============================================================================

import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent


def sources():
    files = []
    for line in (ROOT / "rtl" / "ofg_ist.f").read_text().splitlines():
        if line.strip():
            files.append(str(ROOT / line.strip()))
    return files + [str(ROOT / "rtl" / "checkers" / "ofg_ist_chk.sv")]


def main():
    build = Path(sys.argv[1]) if len(sys.argv) > 1 else ROOT / "build" / "unit_ist"
    runner = get_runner("verilator")
    runner.build(
        sources=sources(),
        includes=[str(ROOT / "rtl" / "include")],
        hdl_toplevel="ofg_ist",
        build_args=["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique", "-O2"],
        build_dir=str(build),
        timescale=("1ns", "1ps"),
    )
    runner.test(
        hdl_toplevel="ofg_ist",
        test_module="test_ist",
        testcase=sys.argv[2:] or None,
        test_dir=str(HERE),
        build_dir=str(build),
        seed=20261220,
    )


if __name__ == "__main__":
    main()
