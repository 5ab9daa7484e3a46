#!/usr/bin/env python3
# ============================================================================
# port_budgets.py
# Unit port budgets from netlists and top wiring
# ============================================================================
"""Writes syn/pnr/port_budgets.tcl, the time each unit port's driver may use.

Every net between two units gets one budget D, counted from the clock edge at
the launching flop. The driving unit must deliver the net at its output port
by D (output delay = period - D) and the receiving unit gets the net at D
(input delay = D), so the two layouts compose into one cycle at every
boundary. A net that passes through a unit without a register carries the
budget of its input plus the time that unit spends on it. The times inside a
unit come from its synthesized netlist (syn/synth.sh) timed alone by
OpenSTA at the slow corner, with a margin for layout. The generic gate
netlist gives which inputs reach which outputs.
"""

import argparse
import json
import os
import re
import subprocess
import sys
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
# Layout margin on the delays of unit synthesis, whose cells are not yet
# sized for their wires, and the port buffer and wire that layout adds to
# every path to an output port
MARGIN = 1.15
PORT = 60
# Arrivals are rounded up to this step, so that a small change of logic
# seldom moves a budget
GRID = 40
# The receiver of any net keeps at least this much of the cycle
RECEIVER_MIN = 480
# The release of the reset synchronizer, buffered over the die to each unit
RESET = 1280
# Ports of the block itself, shared with the logic outside it
EXTERNAL_IN = 768
EXTERNAL_OUT = 768
# A bus of more than this many bits leaves its driver over a long stretch of
# die edge, through wire and buffers that unit synthesis does not see. Its
# receiver keeps what its own netlist needs after the port, and the driver
# gets the rest of the cycle. The other nets of its interface take the same
# rule.
WIDE = 512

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


STA_SCRIPT = """
set lib_dir {lib_dir}
foreach lib [concat [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*] {macro_libs}] {{
  read_liberty $lib
}}
read_verilog {netlist}
link_design {unit}
create_clock -name clk -period {period} [get_ports clk]
create_clock -name launch -period {period}
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay 0 -clock launch $inputs
set_output_delay 0 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 10 [all_outputs]
set_input_transition 0 [get_ports rst_n]
array unset ports_by_name
foreach port_object [concat [all_inputs] [all_outputs]] {{
  lappend ports_by_name([regsub {{\\[.*}} [get_name $port_object] ""]) $port_object
}}
proc worst {{from to}} {{
  set ends [find_timing_paths -from $from -to $to -path_delay max]
  if {{[llength $ends] == 0}} {{
    return ""
  }}
  return [format %.1f [expr {{{period} - [get_property [lindex $ends 0] slack]}}]]
}}
set channel [open {queries} r]
while {{[gets $channel line] >= 0}} {{
  lassign $line output source
  if {{![info exists ports_by_name($output)]}} {{
    continue
  }}
  if {{$source eq "<flop>"}} {{
    set from [get_clocks clk]
  }} elseif {{[info exists ports_by_name($source)]}} {{
    set from $ports_by_name($source)
  }} else {{
    continue
  }}
  puts "delay $output $source [worst $from $ports_by_name($output)]"
}}
close $channel
"""


NEED_SCRIPT = """
set lib_dir {lib_dir}
foreach lib [concat [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*] {macro_libs}] {{
  read_liberty $lib
}}
read_verilog {netlist}
link_design {unit}
create_clock -name clk -period {period} [get_ports clk]
create_clock -name launch -period {period}
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay 0 -clock launch $inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
array unset ports_by_name
foreach port_object [all_inputs] {{
  lappend ports_by_name([regsub {{\\[.*}} [get_name $port_object] ""]) $port_object
}}
foreach name {{{names}}} {{
  if {{![info exists ports_by_name($name)]}} {{
    continue
  }}
  set ends [find_timing_paths -from $ports_by_name($name) -path_delay max]
  if {{[llength $ends] == 0}} {{
    continue
  }}
  puts "need $name [format %.1f [expr {{{period} - [get_property [lindex $ends 0] slack]}}]]"
}}
"""


def needs(unit, work, names):
    """Returns {input port: ps} from the port to the unit's flops and macros.

    Outputs carry no delay here, so paths that pass through to an output port
    are not counted. The unit's netlist must already be in work.
    """
    platform = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms"
    lib_dir = platform / "asap7/lib/NLDM"
    netlist = work / unit / f"{unit}.v"
    if not names:
        return {}
    script = work / f"{unit}.need.tcl"
    script.write_text(NEED_SCRIPT.format(
        lib_dir=lib_dir, period=PERIOD, unit=unit, netlist=netlist, names=" ".join(names),
        macro_libs=" ".join(str(lib_dir / f"{m}.lib") for m in MACROS)))
    out = subprocess.run(["sta", "-no_init", "-exit", str(script)], capture_output=True,
                         text=True, env=dict(os.environ, TMPDIR="/tmp"))
    result = {}
    for line in out.stdout.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[0] == "need":
            result[fields[1]] = float(fields[2])
    return result


def timed(unit, work, reach):
    """Returns {output port: {source: ps}} from the unit's synthesized netlist.

    A source is FLOP, for the arrival from the unit's own flops and macros, or
    an input port, for the delay from that input to the output.
    """
    platform = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms"
    lib_dir = platform / "asap7/lib/NLDM"
    synth_dir = work / unit
    netlist = synth_dir / f"{unit}.v"
    if not netlist.exists():
        params = " ".join(f"{k} {v}" for k, v in PARAMS.get(unit, {}).items())
        # a timing miss of the unit alone still leaves its netlist
        subprocess.run(["bash", str(ROOT / "syn" / "synth.sh"), str(synth_dir), unit],
                       env=dict(os.environ, TMPDIR="/tmp", OFG_PARAMS=params),
                       stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    if not netlist.exists():
        raise SystemExit(f"port_budgets: synthesis of {unit} left no netlist")
    queries = work / f"{unit}.queries"
    queries.write_text("".join(f"{o} {src}\n" for o, sources in reach.items()
                               for src in sources if src != "rst_n"))
    script = work / f"{unit}.sta.tcl"
    script.write_text(STA_SCRIPT.format(
        lib_dir=lib_dir, period=PERIOD, unit=unit, netlist=netlist, queries=queries,
        macro_libs=" ".join(str(lib_dir / f"{m}.lib") for m in MACROS)))
    out = subprocess.run(["sta", "-no_init", "-exit", str(script)], capture_output=True,
                         text=True, env=dict(os.environ, TMPDIR="/tmp"))
    result = {o: {} for o in reach}
    for line in out.stdout.splitlines():
        fields = line.split()
        if len(fields) == 4 and fields[0] == "delay":
            result[fields[1]][fields[2]] = float(fields[3])
    if not any(result.values()):
        raise SystemExit(f"port_budgets: no timing of {unit}\n{out.stdout[-2000:]}")
    return result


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
def wide_nets(netlists, wiring):
    """Returns {net: bits} for the nets of interfaces with a bus wider than WIDE.

    An interface is the set of a unit's outputs that share a name up to the
    last underscore (fsb_cmp_push_*). Its narrow nets leave over the same edge
    as its wide bus, so they take the same rule. The bits are the widest bus.
    """
    result = {}
    for unit, ports in wiring.items():
        if unit not in netlists:
            continue
        outputs = {port: net for port, net in ports.items() if net
                   and netlists[unit]["ports"].get(port, {}).get("direction") == "output"}
        widths = {port: len(netlists[unit]["ports"][port]["bits"]) for port in outputs}
        for port, bits in widths.items():
            if bits <= WIDE:
                continue
            prefix = port[:port.rindex("_") + 1]
            for member, net in outputs.items():
                if member.startswith(prefix):
                    result[net] = max(result.get(net, 0), bits)
    return result


def budgets(classes, wiring, top_inputs, top_outputs, wide=None, need=None):
    wide = wide or {}
    need = need or {}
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
        for source, delay in classes[unit][port].items():
            if source == FLOP:
                start = 0
            elif source == "rst_n":
                start = RESET
            elif wiring[unit].get(source):
                start = solve(wiring[unit][source], trail + (net,))
            else:
                continue
            latest = max(latest, start + delay * MARGIN + PORT)
        latest = int(-(-latest // GRID) * GRID)
        if net in wide_keep:
            latest = max(latest, PERIOD - wide_keep[net] - ROUTE)
        arrival[net] = latest
        net_budget[net] = latest + ROUTE
        return net_budget[net]

    # Receivers of a wide bus keep their own need, unless the bus passes
    # through one of them to another unit
    wide_keep = {}
    for net in wide:
        loads = [(unit, port) for unit, ports in wiring.items() if unit in classes
                 for port, wired in ports.items() if wired == net and port not in classes[unit]]
        through = any(port in sources for unit, port in loads
                      for sources in classes[unit].values())
        if loads and not through:
            keep = max(need.get((unit, port), 0) * MARGIN + PORT for unit, port in loads)
            wide_keep[net] = max(RECEIVER_MIN, int(-(-keep // GRID) * GRID))

    def describe(unit, port):
        paths = classes[unit][port]
        inputs = sorted(p for p in paths if p != FLOP)
        flop = f"{paths[FLOP]:.0f}" if FLOP in paths else "-"
        if inputs:
            return "through:" + ",".join(f"{p}/{paths[p]:.0f}" for p in inputs) + f",flop/{flop}"
        return f"flop/{flop}"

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
                kind = "reset" if port == "rst_n" else "-"
                if net in wide_keep:
                    kind = f"wide/{wide[net]},need/{need.get((unit, port), 0):.0f}"
                rows.append((unit, port, "input", budget, kind))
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
    parser.add_argument("--classes", help="write the delays of every output as JSON")
    parser.add_argument("--work", default="build/port_budgets",
                        help="unit netlists; a unit whose netlist is there is not synthesized again")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        netlists = dict(zip(UNITS, pool.map(lambda u: unit_netlist(u, work), UNITS)))
    reach = {unit: levels(netlists[unit]) for unit in UNITS}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        classes = dict(zip(UNITS, pool.map(lambda u: timed(u, work, reach[u]), UNITS)))
    if args.classes:
        Path(args.classes).write_text(json.dumps(classes, indent=1, sort_keys=True))

    wiring = top_wiring()
    wide = wide_nets(netlists, wiring)
    receivers = {}
    for unit, ports in wiring.items():
        if unit in classes:
            for port, net in ports.items():
                if net in wide and port not in classes[unit]:
                    receivers.setdefault(unit, []).append(port)
    need = {}
    for unit, names in receivers.items():
        for port, ps in needs(unit, work, names).items():
            need[(unit, port)] = ps

    ins, outs = top_ports()
    rows, problems = budgets(classes, wiring, ins, outs, wide, need)
    write_table(rows, Path(args.out))
    for problem in problems:
        print(f"port_budgets: {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
