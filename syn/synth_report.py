#!/usr/bin/env python3
# ============================================================================
# synth_report.py
# Per-unit figures and sign-off rules of one synthesis run
# ============================================================================

import json
import os
import re
import sys
from pathlib import Path

CLOCK_PS = 2560.0
FLOP_MAX_BITS = 4096
WRAPPERS = ("ofg_ram_sp", "ofg_ram_1r1w")
FLOP_ARRAY = "ofg_ram_flop"
MACRO_SHAPE = re.compile(r"^fake\w+_(\d+)x(\d+)$")
# memory [width N] [size N] [offset N] \name, and RTLIL leaves out a width of 1
MEMORY = re.compile(r"^  memory((?: (?:width|size|offset) -?\d+)*) \\(\S+)$")
CHECKS = ("internal", "entering", "hold")
SUMMARY = {
    "tns": re.compile(r"^tns max (-?[0-9.]+)$"),
    "wns": re.compile(r"^wns max (-?[0-9.]+)$"),
    "setup": re.compile(r"^worst slack max (-?[0-9.]+)$"),
    "hold": re.compile(r"^worst slack min (-?[0-9.]+)$"),
}
SDC_COMMANDS = (
    "current_design",
    "create_clock",
    "set_input_delay",
    "set_output_delay",
    "set_driving_cell",
    "set_input_transition",
    "set_false_path",
    "set_load",
    "set_units",
)

# Arrays over the flop limit that may stay in flops. Each holds only while its
# id is listed in dv/known_issues.txt, so deleting the line there brings the
# failure back.
WAIVERS = {
    "synth::cmp_record_arrays": r"(^ofg_cmp|\.u_cmp)\..*\.u_records$",
}


class Failure(Exception):
    pass


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def macro_areas(lib_dir):
    areas = {}
    for path in Path(lib_dir).glob("fake*.lib"):
        found = re.search(r"^\s*area\s*:\s*([0-9.]+)", path.read_text(errors="replace"), re.M)
        if found:
            areas[path.stem] = float(found.group(1))
    return areas


def known_ids(root):
    path = root / "dv" / "known_issues.txt"
    ids = set()
    for line in path.read_text().splitlines():
        if line and not line.startswith("#"):
            ids.add(line.split()[0])
    return ids


def arrays(path):
    """Every array of the simulation wrappers' elaboration, by instance."""
    found = []
    module = None
    for line in Path(path).read_text(errors="replace").splitlines():
        if line.startswith("module "):
            name = line.split(" ", 1)[1].lstrip("\\")
            definition, _, instance = name.partition("$")
            module = (definition, instance or definition)
            continue
        if not line.startswith("  memory "):
            continue
        memory = MEMORY.match(line)
        if memory is None or module is None:
            raise Failure(f"arrays.il: unparsed line: {line.strip()}")
        fields = memory.group(1).split()
        options = dict(zip(fields[::2], (int(value) for value in fields[1::2])))
        width = options.get("width", 1)
        size = options.get("size", 1)
        found.append(
            {
                "definition": module[0],
                "path": module[1],
                "name": memory.group(2),
                "bits": width * size,
                "shape": f"{size} x {width}",
            }
        )
    return found


def hierarchy(stat):
    modules = {name.lstrip("\\"): entry for name, entry in stat["modules"].items()}
    totals = {}

    def count(name):
        if name in totals:
            return totals[name]
        cells = 0
        macros = {}
        for kind, number in modules[name]["num_cells_by_type"].items():
            if kind in modules:
                sub_cells, sub_macros = count(kind)
                cells += number * sub_cells
                for macro, used in sub_macros.items():
                    macros[macro] = macros.get(macro, 0) + number * used
            elif kind.startswith("fake"):
                macros[kind] = macros.get(kind, 0) + number
            else:
                cells += number
        totals[name] = (cells, macros)
        return totals[name]

    return modules, count


def summary(path):
    values = {}
    for line in path.read_text(errors="replace").splitlines():
        for key, pattern in SUMMARY.items():
            found = pattern.match(line.strip())
            if found:
                values[key] = float(found.group(1))
    missing = [key for key in SUMMARY if key not in values]
    if missing:
        raise Failure(f"timing.rpt: no {', '.join(missing)} line")
    return values


def unit_rows(path):
    units = {}
    for line in path.read_text().splitlines():
        fields = line.split("\t")
        if len(fields) != 6 or fields[2] not in CHECKS:
            raise Failure(f"units.tsv: unparsed line: {line}")
        unit, module, check, slack, start, end = fields
        found = re.match(r"^(>=)?(-?[0-9]+\.[0-9])$", slack)
        if slack != "none" and found is None:
            raise Failure(f"units.tsv: unparsed slack: {line}")
        entry = units.setdefault(unit, {"module": module})
        if found is None:
            entry[check] = (None, start, end, False)
        else:
            entry[check] = (float(found.group(2)), start, end, bool(found.group(1)))
    for unit, entry in units.items():
        missing = [check for check in CHECKS if check not in entry]
        if missing:
            raise Failure(f"units.tsv: {unit} has no {', '.join(missing)} row")
    if not units:
        raise Failure("units.tsv: no unit")
    return units


def sdc_delays(sdc_path, ports_path):
    ports = {}
    for line in ports_path.read_text().splitlines():
        fields = line.split("\t")
        if len(fields) != 2 or fields[0] not in ("input", "output"):
            raise Failure(f"ports.tsv: unparsed line: {line}")
        ports[fields[1]] = fields[0]

    delays = {name: set() for name in ports}
    period = None
    text = sdc_path.read_text().replace("\\\n", " ")
    for line in text.splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        command = line.split()[0]
        if command not in SDC_COMMANDS:
            raise Failure(f"{sdc_path.name}: unparsed line: {line}")
        if command == "create_clock":
            found = re.search(r"-period ([0-9.]+) .*\[get_ports \{clk\}\]", line)
            if found is None:
                raise Failure(f"{sdc_path.name}: unparsed clock: {line}")
            period = float(found.group(1))
        if command in ("set_input_delay", "set_output_delay"):
            found = re.search(r"\[get_ports \{([^}]+)\}\]$", line)
            if found is None:
                raise Failure(f"{sdc_path.name}: unparsed delay: {line}")
            kind = "input" if command == "set_input_delay" else "output"
            for bound in ("-min", "-max"):
                if f" {bound} " in f" {line} ":
                    delays.setdefault(found.group(1), set()).add((kind, bound))
    return ports, delays, period


# ----------------------------------------------------------------------------
# Rules
# ----------------------------------------------------------------------------
def waived(path, known):
    for issue, pattern in WAIVERS.items():
        if issue in known and re.search(pattern, path):
            return issue
    return None


def array_rows(plan, found):
    by_path = {entry["path"]: entry for entry in plan["instances"]}
    rows = []
    for array in found:
        macros = []
        if array["definition"] in WRAPPERS:
            mapped = by_path.get(array["path"] + ".u_macro")
            if mapped is None:
                raise Failure(f"{array['path']}: no macro wrapper in the netlist")
            macros = mapped["macros"]
        rows.append(
            {
                "path": array["path"] if array["definition"] in WRAPPERS else f"{array['path']}.{array['name']}",
                "shape": array["shape"],
                "bits": array["bits"],
                "macros": macros,
            }
        )

    # Parallel-read arrays are one vector per instance, not a memory.
    for entry in plan["instances"]:
        if entry["definition"] == FLOP_ARRAY:
            bits = entry["ports"].get("rd_data", 0)
            rows.append({"path": entry["path"], "shape": f"{bits} bits read", "bits": bits, "macros": []})
    return sorted(rows, key=lambda row: row["path"])


def mapping(row):
    if not row["macros"]:
        return "flops"
    kinds = sorted(set(row["macros"]))
    return ", ".join(f"{row['macros'].count(kind)} x {kind}" for kind in kinds)


def capacity(macros):
    bits = 0
    for macro in macros:
        shape = MACRO_SHAPE.match(macro)
        if shape is None:
            raise Failure(f"macro {macro}: shape not in its name")
        bits += int(shape.group(1)) * int(shape.group(2))
    return bits


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def slack_text(entry):
    if entry[0] is None:
        return "-"
    return f"{'>=' if entry[3] else ''}{entry[0]:+.1f}"


def section(title):
    print()
    print(title)
    print("-" * len(title))


def report(out_dir, top, root, lib_dir):
    known = known_ids(root)
    verdicts = []
    areas = macro_areas(lib_dir)
    plan = json.loads((out_dir / "plan.json").read_text())
    # the log lines of read_liberty come ahead of the JSON
    text = (out_dir / "stat.json").read_text()
    stat = json.loads(text[text.index("{") :])
    modules, count = hierarchy(stat)
    if top not in modules:
        raise Failure(f"stat.json: no module {top}")
    leftover = sorted({kind for entry in modules.values() for kind in entry["num_cells_by_type"] if kind.startswith("$")})
    if leftover:
        raise Failure("unmapped cells: " + " ".join(leftover))
    timing = summary(out_dir / "timing.rpt")
    units = unit_rows(out_dir / "units.tsv")
    ports, delays, period = sdc_delays(out_dir / "constraints_used.sdc", out_dir / "ports.tsv")

    cells, macros = count(top)
    print(f"{top}: {cells:,} cells, {sum(macros.values())} macros, {modules[top]['area']:,.0f} um2, clock {CLOCK_PS:.0f} ps")

    # units
    section("Units")
    print(
        f"{'unit':<14} {'module':<14} {'cells':>10} {'area um2':>10}  {'internal':>9} {'entering':>9} {'hold':>7}  macros"
    )
    unit_cells = 0
    for unit, entry in sorted(units.items()):
        module = entry["module"]
        if module not in modules:
            raise Failure(f"stat.json: no module {module} for {unit}")
        sub_cells, sub_macros = count(module)
        unit_cells += sub_cells
        listed = ", ".join(f"{used_count} {kind}" for kind, used_count in sorted(sub_macros.items())) or "-"
        print(
            f"{unit:<14} {module:<14} {sub_cells:>10,} {modules[module]['area']:>10,.0f}  "
            f"{slack_text(entry['internal']):>9} {slack_text(entry['entering']):>9} {slack_text(entry['hold']):>7}  {listed}"
        )
    if len(units) > 1:
        print(f"{'top level':<14} {top:<14} {cells - unit_cells:>10,}")

    # macros
    section("Macros")
    unknown = sorted(kind for kind in macros if kind not in areas)
    if unknown:
        raise Failure(f"no area in {lib_dir} for " + " ".join(unknown))
    print(f"{'macro':<22} {'count':>6} {'um2 each':>9} {'um2':>9}")
    for kind, number in sorted(macros.items()):
        print(f"{kind:<22} {number:>6} {areas[kind]:>9.1f} {areas[kind] * number:>9.0f}")
    macro_area = sum(areas[kind] * number for kind, number in macros.items())
    print(f"{'total':<22} {sum(macros.values()):>6} {'':>9} {macro_area:>9.0f}")

    # worst paths
    section("Worst paths")
    print(f"{'unit':<14} {'check':<9} {'slack ps':>9}  startpoint -> endpoint")
    for unit, entry in sorted(units.items()):
        for check in CHECKS:
            slack, start, end, bound = entry[check]
            if slack is not None and not bound:
                print(f"{unit:<14} {check:<9} {slack:>9.1f}  {start} -> {end}")

    # port constraints
    section("Port constraints")
    inputs = [name for name, kind in ports.items() if kind == "input" and name != "clk"]
    outputs = [name for name, kind in ports.items() if kind == "output"]
    bare_inputs = [n for n in inputs if delays.get(n, set()) != {("input", "-min"), ("input", "-max")}]
    bare_outputs = [n for n in outputs if delays.get(n, set()) != {("output", "-min"), ("output", "-max")}]
    verdicts.append(
        ("clock clk at 2,560 ps", [] if period == CLOCK_PS else [f"clock period {period} ps in the SDC"])
    )
    verdicts.append(
        (f"separate -min and -max input delays on every data input ({len(inputs)})", [f"input {n}" for n in bare_inputs])
    )
    verdicts.append(
        (f"separate -min and -max output delays on every output ({len(outputs)})", [f"output {n}" for n in bare_outputs])
    )
    for title, problems in verdicts[-3:]:
        print(f"{'FAIL' if problems else 'PASS'}  {title}")
        for problem in problems[:20]:
            print(f"      {problem}")

    # timing
    section("Timing")
    print(f"worst setup {timing['setup']:+.1f} ps, total negative {timing['tns']:.1f} ps, worst hold {timing['hold']:+.1f} ps")
    setup_breaks = []
    for unit, entry in sorted(units.items()):
        for check in ("internal", "entering"):
            slack, start, end, bound = entry[check]
            if slack is None or slack >= 0:
                continue
            if bound:
                setup_breaks.append(f"{unit} {check} not resolved, every enumerated path entered from outside")
            else:
                setup_breaks.append(f"{unit} {check} {slack:+.1f} ps from {start}")
    if timing["setup"] < 0 and not setup_breaks:
        setup_breaks.append(f"worst setup {timing['setup']:+.1f} ps outside every unit")
    title = "setup slack 0 ps or more on every path"
    verdicts.append((title, setup_breaks))
    print(f"{'FAIL' if setup_breaks else 'PASS'}  {title}")
    for line in setup_breaks:
        print(f"      {line}")
    print("NOTE  hold is repaired in layout, so the hold figures are reported only")

    # arrays
    section("Arrays")
    rows = array_rows(plan, arrays(out_dir / "arrays.il"))
    width = max([len(row["path"]) for row in rows] + [8])
    print(f"{'instance':<{width}} {'words x bits':>16} {'bits':>7}  mapping")
    large_breaks, large_waived, small_breaks = [], [], []
    for row in rows:
        print(f"{row['path']:<{width}} {row['shape']:>16} {row['bits']:>7}  {mapping(row)}")
        if row["macros"] and capacity(row["macros"]) < row["bits"]:
            large_breaks.append(f"{row['path']}: {capacity(row['macros'])} macro bits for {row['bits']}")
        if row["bits"] > FLOP_MAX_BITS and not row["macros"]:
            issue = waived(row["path"], known)
            if issue:
                large_waived.append(f"{row['path']} ({issue})")
            else:
                large_breaks.append(f"{row['path']}: {row['bits']} bits in flops")
        if row["bits"] <= FLOP_MAX_BITS and row["macros"]:
            small_breaks.append(f"{row['path']}: {row['bits']} bits in macros")
    large = sum(1 for row in rows if row["bits"] > FLOP_MAX_BITS)
    title = f"arrays over {FLOP_MAX_BITS:,} bits map to macros ({large})"
    verdicts.append((title, large_breaks))
    print()
    print(f"{'FAIL' if large_breaks else 'PASS'}  {title}{' except known issues' if large_waived else ''}")
    for line in large_breaks + large_waived:
        print(f"      {line}")
    title = f"arrays of {FLOP_MAX_BITS:,} bits or fewer stay in flops ({len(rows) - large})"
    verdicts.append((title, small_breaks))
    print(f"{'FAIL' if small_breaks else 'PASS'}  {title}")
    for line in small_breaks:
        print(f"      {line}")

    # result
    section("Result")
    failed = [title for title, problems in verdicts if problems]
    for title in failed:
        print(f"FAIL  {title}")
    print(f"synth: {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    out_dir = Path(sys.argv[1])
    top = sys.argv[2]
    root = Path(__file__).resolve().parent.parent
    lib_dir = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms/asap7/lib/NLDM"
    try:
        return report(out_dir, top, root, lib_dir)
    except (Failure, OSError, ValueError, KeyError) as error:
        print(f"synth: FAIL, {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
