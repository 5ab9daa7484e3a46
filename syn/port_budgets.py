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
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# ----------------------------------------------------------------------------
# Budget rules, ps
# ----------------------------------------------------------------------------
PERIOD = 2560
# A flop straight at the port: clock to output, the port buffer and the
# repeated route across the die to the receiving unit
REGISTERED = 640
# Logic between the unit's flops and its port, and the same route
FROM_LOGIC = 1280
# Logic between an input and an output port of one unit
THROUGH_LOGIC = 640
# An input wired to an output port with no cell between them
THROUGH_WIRE = 160
# The receiver of any net keeps at least this much of the cycle
RECEIVER_MIN = 640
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

SEQUENTIAL = re.compile(r"^\$(a?dff|dffe|adffe|sdff|sdffe|sdffce|dffsr|dffsre|"
                        r"aldff|aldffe|dlatch|adlatch|dlatchsr|ff)$")


# ============================================================================
# Unit netlists
# ============================================================================
def unit_netlist(unit, work):
    files = subprocess.run([str(ROOT / "syn" / "file_list.sh"), unit], check=True,
                           capture_output=True, text=True).stdout.split()
    macro_libs = " ".join(
        str(Path(flow_home()) / "platforms/asap7/lib/NLDM" / f"{m}.lib") for m in MACROS)
    params = " ".join(f"-G {k}={v}" for k, v in PARAMS.get(unit, {}).items())
    out = work / f"{unit}.json"
    script = work / f"{unit}.ys"
    script.write_text(
        f"read_liberty -lib {macro_libs}\n"
        f"read_slang -DOFG_SYN_MACROS -DSYNTHESIS -I {ROOT}/rtl/include "
        f"--ignore-assertions --top {unit} {params} {' '.join(files)}\n"
        f"hierarchy -check -top {unit}\n"
        "proc\nflatten\nopt_clean -purge\n"
        f"write_json {out}\n")
    subprocess.run(["yosys", "-q", "-s", str(script)], check=True,
                   env={"TMPDIR": "/tmp", "PATH": "/usr/local/bin:/usr/bin:/bin:"
                        + str(Path(sys.executable).parent)})
    return json.loads(out.read_text())["modules"][unit]


def flow_home():
    import os
    return os.environ.get("FLOW_HOME", "/opt/orfs/flow")


def classify(module):
    """Returns {output port: (kind, {input ports})} for one flattened unit.

    kind is 'registered' when every bit comes straight from a flop or macro,
    'wire' when it comes straight from input ports, 'logic' otherwise. The set
    holds the input ports in the combinational cone of the port.
    """
    driver = {}
    inputs_of = {}
    for name, cell in module["cells"].items():
        kind = cell["type"]
        dirs = cell.get("port_directions", {})
        outs = [b for p, bits in cell["connections"].items()
                if dirs.get(p) == "output" for b in bits if isinstance(b, int)]
        ins = [b for p, bits in cell["connections"].items()
               if dirs.get(p) == "input" for b in bits if isinstance(b, int)]
        sequential = SEQUENTIAL.match(kind) is not None or not kind.startswith("$")
        if kind.startswith("$mem"):
            # an asynchronous read port depends on its address only
            clocked = "1" in str(cell["parameters"].get("RD_CLK_ENABLE", "0"))
            ins = [] if clocked else [
                b for p in ("RD_ADDR", "RD_EN") for b in cell["connections"].get(p, [])
                if isinstance(b, int)]
        for bit in outs:
            driver[bit] = name
        inputs_of[name] = [] if sequential else ins

    port_bits = {}
    for port, info in module["ports"].items():
        for bit in info["bits"]:
            if isinstance(bit, int) and info["direction"] == "input":
                port_bits[bit] = port

    result = {}
    for port, info in module["ports"].items():
        if info["direction"] != "output":
            continue
        reached = set()
        kinds = set()
        for bit in info["bits"]:
            if not isinstance(bit, int):
                kinds.add("registered")
                continue
            if bit in port_bits:
                kinds.add("wire")
                reached.add(port_bits[bit])
                continue
            cell = driver.get(bit)
            if cell is None:
                kinds.add("registered")
                continue
            if not inputs_of[cell]:
                kinds.add("registered")
                continue
            kinds.add("logic")
            seen = {bit}
            stack = [bit]
            while stack:
                current = stack.pop()
                if current in port_bits:
                    reached.add(port_bits[current])
                    continue
                source = driver.get(current)
                if source is None:
                    continue
                for nxt in inputs_of[source]:
                    if nxt not in seen:
                        seen.add(nxt)
                        stack.append(nxt)
        kind = "logic" if "logic" in kinds else ("wire" if "wire" in kinds else "registered")
        result[port] = (kind, reached)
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

    net_budget = {}
    for net in top_inputs:
        net_budget[net] = RESET if net == "rst_n" else EXTERNAL_IN
    # the synchronized reset
    for unit, ports in wiring.items():
        if unit == "ofg_rst_sync":
            for port, net in ports.items():
                if port == "rst_out_n":
                    net_budget[net] = RESET

    def solve(net, trail=()):
        if net in net_budget:
            return net_budget[net]
        if net in trail:
            raise SystemExit(f"port_budgets: combinational loop through {' '.join(trail)}")
        unit, port = drivers[net]
        kind, reached = classes[unit][port]
        upstream = [solve(wiring[unit][p], trail + (net,)) for p in reached
                    if wiring[unit].get(p)]
        if kind == "registered":
            value = REGISTERED
        elif not upstream:
            value = FROM_LOGIC
        else:
            value = max(upstream) + (THROUGH_WIRE if kind == "wire" else THROUGH_LOGIC)
            if kind == "logic":
                value = max(value, FROM_LOGIC)
        net_budget[net] = value
        return value

    received = {net for unit, ports in wiring.items() if unit in classes
                for port, net in ports.items() if port not in classes[unit]}
    rows = []
    problems = []
    for unit in UNITS:
        for port, net in sorted(wiring.get(unit, {}).items()):
            if port == "clk" or not net:
                continue
            if port in classes[unit]:
                kind, reached = classes[unit][port]
                if net in top_outputs and net not in received:
                    rows.append((unit, port, "output", EXTERNAL_OUT, kind))
                    continue
                d = solve(net)
                delay = PERIOD - d
                if net in top_outputs:
                    delay = max(delay, EXTERNAL_OUT)
                rows.append((unit, port, "output", delay, kind))
                if PERIOD - d < RECEIVER_MIN:
                    problems.append(f"{unit}.{port} leaves {PERIOD - d} ps to its receivers")
            else:
                d = solve(net) if net in drivers or net in net_budget else EXTERNAL_IN
                rows.append((unit, port, "input", d, "reset" if port == "rst_n" else ""))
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
        lines.append(f"  {unit:8} {port:28} {direction:6} {delay:5} {kind or '-'}")
    lines.append("}")
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(ROOT / "syn" / "pnr" / "port_budgets.tcl"))
    parser.add_argument("--classes", help="write the per-port classes as JSON")
    args = parser.parse_args()

    classes = {}
    with tempfile.TemporaryDirectory(dir="/tmp") as work:
        for unit in UNITS:
            module = unit_netlist(unit, Path(work))
            classes[unit] = classify(module)
            print(f"{unit}: {len(classes[unit])} outputs", file=sys.stderr)
    if args.classes:
        Path(args.classes).write_text(json.dumps(
            {u: {p: [k, sorted(r)] for p, (k, r) in c.items()} for u, c in classes.items()},
            indent=1))

    ins, outs = top_ports()
    rows, problems = budgets(classes, top_wiring(), ins, outs)
    write_table(rows, Path(args.out))
    for problem in problems:
        print(f"port_budgets: {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
