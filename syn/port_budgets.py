#!/usr/bin/env python3
# ============================================================================
# port_budgets.py
# Unit port budgets from the netlists and the top wiring
# ============================================================================
"""Writes syn/pnr/port_budgets.tcl, the time each unit port's driver may use.

Every net between two units gets one budget D, counted from the clock edge at
the launching flop. The driving unit must deliver the net at its output port
by D (output delay = period - D) and the receiving unit gets the net at D
(input delay = D), so the two layouts compose into one cycle at every
boundary. A net that passes through a unit without a register carries the
budget of its input plus the time that unit may spend on it.
"""

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# ----------------------------------------------------------------------------
# Budget rules, ps
# ----------------------------------------------------------------------------
PERIOD = 2560
# Repeated route between two units, port buffers included. The driver must
# deliver a net this much before the receiver's input delay.
ROUTE = 320
# Clock to output of the launching flop and its wire to the port
LAUNCH = 240
# One level of two-input logic at the slow corner, with its wire
LEVEL = 40
# Arrivals are rounded up to this step, so that a small change of logic
# depth seldom moves a budget
GRID = 80
# The receiver of any net keeps at least this much of the cycle
RECEIVER_MIN = 480
# The release of the reset synchronizer, buffered over the die to each unit
RESET = 1280
# Ports of the block itself, shared with the logic outside it
EXTERNAL_IN = 768
EXTERNAL_OUT = 768

UNITS = ["ofg_rx", "ofg_msg", "ofg_ist", "ofg_fsb", "ofg_cmp", "ofg_acc",
         "ofg_trg", "ofg_log", "ofg_mdl", "ofg_csr"]

# Port structure does not depend on the sizes, so the largest units are read
# at their layout sizes.
PARAMS = {
    "ofg_msg": {"LANDINGS": 1, "TYPES": 2},
    "ofg_cmp": {"GROUPS": 1, "LANES": 4},
}

MACROS = ["fakeram7_64x256", "fakeram7_256x256", "fakeram7_128x64",
          "fakeram7_2048x39", "fakeram7_256x32", "fakeregfile_128x64"]

FLOP = "<flop>"


# ============================================================================
# Unit netlists
# ============================================================================
def unit_netlist(unit, work):
    files = subprocess.run([str(ROOT / "syn" / "file_list.sh"), unit], check=True,
                           capture_output=True, text=True).stdout.split()
    platform = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms"
    macro_libs = " ".join(str(platform / "asap7/lib/NLDM" / f"{m}.lib") for m in MACROS)
    adders = platform / "common" / "lcu_kogge_stone.v"
    params = " ".join(f"-G {k}={v}" for k, v in PARAMS.get(unit, {}).items())
    out = work / f"{unit}.json"
    script = work / f"{unit}.ys"
    script.write_text(
        f"read_liberty -lib {macro_libs}\n"
        f"read_slang -DOFG_SYN_MACROS -DSYNTHESIS -I {ROOT}/rtl/include "
        f"--ignore-assertions --top {unit} {params} {' '.join(files)}\n"
        f"hierarchy -check -top {unit}\n"
        f"synth -top {unit} -flatten -noabc -extra-map {adders}\n"
        "opt -purge\n"
        f"write_json {out}\n")
    subprocess.run(["yosys", "-q", "-s", str(script)], check=True,
                   env=dict(os.environ, TMPDIR="/tmp"))
    return json.loads(out.read_text())["modules"][unit]


def levels(module):
    """Returns {output port: {source: gate levels}} for one gate-level unit.

    A source is an input port or FLOP (any flop, macro or constant). The
    levels are the most two-input gates on a path from the source to the
    port, inverters and buffers not counted.
    """
    driver = {}
    fanin = {}
    weight = {}
    for name, cell in module["cells"].items():
        kind = cell["type"]
        dirs = cell.get("port_directions", {})
        outs = [b for p, bits in cell["connections"].items()
                if dirs.get(p) == "output" for b in bits if isinstance(b, int)]
        ins = [b for p, bits in cell["connections"].items()
               if dirs.get(p) == "input" for b in bits if isinstance(b, int)]
        combinational = kind.startswith("$_") and "DFF" not in kind and "DLATCH" not in kind \
            and "SR_" not in kind
        for bit in outs:
            driver[bit] = name
        fanin[name] = ins if combinational else None
        weight[name] = 0 if kind in ("$_NOT_", "$_BUF_") else 1

    sources = {}
    for port, info in module["ports"].items():
        if info["direction"] == "input":
            for bit in info["bits"]:
                if isinstance(bit, int):
                    sources[bit] = {port: 0}

    memo = {}

    def arrival(bit):
        if not isinstance(bit, int):
            return {FLOP: 0}
        if bit in sources:
            return sources[bit]
        if bit in memo:
            return memo[bit]
        stack = [bit]
        while stack:
            current = stack[-1]
            if current in memo or current in sources:
                stack.pop()
                continue
            cell = driver.get(current)
            if cell is None or fanin[cell] is None:
                memo[current] = {FLOP: 0}
                stack.pop()
                continue
            pending = [b for b in fanin[cell] if isinstance(b, int)
                       and b not in memo and b not in sources]
            if pending:
                stack.extend(pending)
                continue
            result = {}
            for b in fanin[cell]:
                upstream = sources.get(b) if isinstance(b, int) and b in sources else (
                    memo[b] if isinstance(b, int) else {FLOP: 0})
                for source, depth in upstream.items():
                    depth += weight[cell]
                    if depth > result.get(source, -1):
                        result[source] = depth
            memo[current] = result or {FLOP: 0}
            stack.pop()
        return memo[bit]

    result = {}
    for port, info in module["ports"].items():
        if info["direction"] != "output":
            continue
        merged = {}
        for bit in info["bits"]:
            for source, depth in arrival(bit).items():
                merged[source] = max(merged.get(source, 0), depth)
        result[port] = merged
    return result


# ============================================================================
# Top wiring
# ============================================================================
def top_wiring():
    """Returns ({net: (unit, port)} drivers, {net: [(unit, port)]} loads)."""
    text = (ROOT / "rtl" / "top" / "ofg_top.v").read_text()
    instance = re.compile(r"^\s*(ofg_\w+)\s+(?:#\s*\(.*?\)\s*)?(u_\w+)\s*\((.*?)\n\s*\);",
                          re.S | re.M)
    connection = re.compile(r"\.(\w+)\s*\(\s*([\w\[\]+:]*)\s*\)")
    wiring = {}
    for match in instance.finditer(text):
        module = match.group(1)
        for port, net in connection.findall(match.group(3)):
            wiring.setdefault(module, {})[port] = re.sub(r"\[.*", "", net) if net else ""
    return wiring


# ============================================================================
# Budgets
# ============================================================================
def budgets(classes, wiring, top_inputs, top_outputs):
    drivers = {}
    for unit, ports in wiring.items():
        if unit not in classes:
            continue
        for port, net in ports.items():
            if port in classes[unit] and net:
                drivers[net] = (unit, port)
    received = {net for unit, ports in wiring.items() if unit in classes
                for port, net in ports.items() if port not in classes[unit]}

    arrival = {}
    net_budget = {}
    for net in top_inputs:
        net_budget[net] = RESET if net == "rst_n" else EXTERNAL_IN
    for unit, ports in wiring.items():
        if unit == "ofg_rst_sync":
            net_budget[ports["rst_out_n"]] = RESET

    def solve(net, trail=()):
        if net in net_budget:
            return net_budget[net]
        if net in trail:
            raise SystemExit(f"port_budgets: loop through {' '.join(trail + (net,))}")
        unit, port = drivers[net]
        latest = 0
        for source, depth in classes[unit][port].items():
            if source == FLOP:
                start = LAUNCH
            elif wiring[unit].get(source):
                start = solve(wiring[unit][source], trail + (net,))
            else:
                continue
            latest = max(latest, start + depth * LEVEL)
        latest = -(-latest // GRID) * GRID
        arrival[net] = latest
        net_budget[net] = latest + ROUTE
        return net_budget[net]

    def describe(unit, port):
        paths = classes[unit][port]
        inputs = sorted(p for p in paths if p != FLOP)
        if inputs:
            return "through:" + ",".join(f"{p}/{paths[p]}" for p in inputs)
        depth = paths.get(FLOP, 0)
        return "flop" if depth == 0 else f"logic/{depth}"

    rows = []
    problems = []
    for unit in UNITS:
        for port, net in sorted(wiring.get(unit, {}).items()):
            if port == "clk" or not net:
                continue
            if port in classes[unit]:
                if net in top_outputs and net not in received:
                    rows.append((unit, port, "output", EXTERNAL_OUT, describe(unit, port)))
                    continue
                budget = solve(net)
                delay = PERIOD - arrival[net]
                if net in top_outputs:
                    delay = max(delay, EXTERNAL_OUT)
                rows.append((unit, port, "output", delay, describe(unit, port)))
                if PERIOD - budget < RECEIVER_MIN:
                    problems.append(f"{unit}.{port} reaches its receivers at {budget} ps")
            else:
                budget = solve(net) if net in drivers or net in net_budget else EXTERNAL_IN
                rows.append((unit, port, "input", budget, "reset" if port == "rst_n" else "-"))
    return rows, problems


def top_ports():
    text = (ROOT / "rtl" / "top" / "ofg_top.v").read_text()
    header = text[:text.index(");")]
    ins = set(re.findall(r"input\s+wire\s+(?:\[[^\]]*\]\s*)?(\w+)", header))
    outs = set(re.findall(r"output\s+wire\s+(?:\[[^\]]*\]\s*)?(\w+)", header))
    return ins, outs


def write_table(rows, path):
    lines = [
        "# " + "=" * 76,
        "# port_budgets.tcl",
        "# Port delays of every unit, generated by syn/port_budgets.py",
        "# " + "=" * 76,
        "",
        "# Generated file: edit syn/port_budgets.py and run it again.",
        "# unit port direction delay(ps) driver",
        "set ofg_port_budgets {",
    ]
    for unit, port, direction, delay, kind in rows:
        lines.append(f"  {unit:8} {port:28} {direction:6} {delay:5} {kind}")
    lines.append("}")
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(ROOT / "syn" / "pnr" / "port_budgets.tcl"))
    parser.add_argument("--classes", help="write the gate levels of every output as JSON")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    with tempfile.TemporaryDirectory(dir="/tmp") as work:
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            netlists = dict(zip(UNITS, pool.map(lambda u: unit_netlist(u, Path(work)), UNITS)))
    classes = {unit: levels(netlists[unit]) for unit in UNITS}
    if args.classes:
        Path(args.classes).write_text(json.dumps(classes, indent=1, sort_keys=True))

    ins, outs = top_ports()
    rows, problems = budgets(classes, top_wiring(), ins, outs)
    write_table(rows, Path(args.out))
    for problem in problems:
        print(f"port_budgets: {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
