#!/usr/bin/env python3
# ============================================================================
# check_cells.py
# Liberty-function cell models against ASAP7 Verilog
# ============================================================================

import argparse
import fnmatch
import gzip
import random
import re
import shlex
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_gls  # noqa: E402

ROOT = run_gls.ROOT
SYNTH_SCRIPT = ROOT / "syn/synth.sh"

STATE_GROUPS = {"ff", "latch", "statetable"}
UNSUPPORTED_GROUPS = {"bus", "bundle", "ff_bank", "latch_bank", "test_cell"}
STATE_ATTRIBUTES = {
    "ff":    {"clocked_on", "clocked_on_also", "next_state", "clear", "preset",
              "clear_preset_var1", "clear_preset_var2", "power_down_function"},
    "latch": {"enable", "enable_also", "data_in", "clear", "preset",
              "clear_preset_var1", "clear_preset_var2", "power_down_function"},
}
WALK_STEPS_PER_EVENT = 64
HISTORY_STEPS        = 4
SHOWN_CASES          = 4


class CheckError(Exception):
    pass


# ============================================================================
# Liberty reader
# ============================================================================
TOKEN = re.compile(r'"(?:[^"\\]|\\.)*"|/\*.*?\*/|\\[ \t]*\r?\n|[{}();:,]|[^\s{}();:,"\\]+|\S',
                   re.S)


class Group:
    def __init__(self, kind, args, line):
        self.kind = kind
        self.args = args
        self.line = line
        self.attributes = {}
        self.groups = []

    def children(self, kind):
        return [group for group in self.groups if group.kind == kind]


def unquote(text):
    return text[1:-1] if text.startswith('"') else text


def parse_liberty(path):
    """Library group of a Liberty file; any statement it cannot read raises CheckError."""
    opener = gzip.open if path.suffix == ".gz" else open
    with opener(path, "rt") as handle:
        text = handle.read()
    tokens = []
    line, last = 1, 0
    for match in TOKEN.finditer(text):
        token = match.group(0)
        line += text.count("\n", last, match.start())
        last = match.start()
        if not (token.startswith("/*") or token[0] == "\\" and token[1:].isspace()):
            tokens.append((token, line))

    def fail(position, message):
        where = tokens[position][1] if position < len(tokens) else line
        raise CheckError(f"{path.name} line {where}: {message}")

    def arguments(position):
        args, current = [], []
        while position < len(tokens) and tokens[position][0] != ")":
            token = tokens[position][0]
            if token == ",":
                args.append(" ".join(current))
                current = []
            elif token in "{};:(":
                fail(position, f"'{token}' inside an argument list")
            else:
                current.append(unquote(token))
            position += 1
        if position >= len(tokens):
            fail(position, "argument list not closed")
        if current or args:
            args.append(" ".join(current))
        return args, position + 1

    root = Group("file", [], 1)
    stack = [root]
    position = 0
    while position < len(tokens):
        token, token_line = tokens[position]
        if token == "}":
            if len(stack) == 1:
                fail(position, "'}' without a group")
            stack.pop()
            position += 1
            continue
        if token == ";":
            position += 1
            continue
        if not re.match(r"[A-Za-z_]", token):
            fail(position, f"statement starts with '{token}'")
        following = tokens[position + 1][0] if position + 1 < len(tokens) else ""
        if following == ":":
            # A simple attribute ends at its semicolon or, without one, at the line end
            value, position = [], position + 2
            while position < len(tokens) and tokens[position][0] not in (";", "}") \
                    and tokens[position][1] == token_line:
                if tokens[position][0] in "{(":
                    fail(position, f"'{tokens[position][0]}' in the value of {token}")
                value.append(unquote(tokens[position][0]))
                position += 1
            if not value:
                fail(position, f"attribute {token} has no value")
            stack[-1].attributes[token] = " ".join(value)
        elif following == "(":
            args, position = arguments(position + 2)
            if position < len(tokens) and tokens[position][0] == "{":
                group = Group(token, args, token_line)
                stack[-1].groups.append(group)
                stack.append(group)
                position += 1
            else:
                stack[-1].attributes.setdefault(token, args)
        else:
            fail(position, f"statement {token} is neither an attribute nor a group")
    if len(stack) != 1:
        raise CheckError(f"{path.name}: group {stack[-1].kind} ({', '.join(stack[-1].args)}) "
                         f"from line {stack[-1].line} not closed")
    libraries = root.children("library")
    if len(libraries) != 1:
        raise CheckError(f"{path.name}: {len(libraries)} library groups")
    return libraries[0]


# ============================================================================
# Liberty functions
# ============================================================================
EXPRESSION_TOKEN = re.compile(r"\s*([A-Za-z_][A-Za-z0-9_]*|[01]|[!'*&+|^()])")


def parse_function(text):
    """Liberty boolean expression as a nested tuple tree.

    Inversion binds first, then XOR, then AND (including juxtaposition), then OR.
    """
    tokens = []
    position = 0
    text = text.strip()
    while position < len(text):
        match = EXPRESSION_TOKEN.match(text, position)
        if match is None:
            raise CheckError(f"unreadable function '{text}'")
        tokens.append(match.group(1))
        position = match.end()
        while position < len(text) and text[position].isspace():
            position += 1
    index = 0

    def peek():
        return tokens[index] if index < len(tokens) else None

    def take():
        nonlocal index
        index += 1
        return tokens[index - 1]

    def primary():
        token = peek()
        if token is None:
            raise CheckError(f"function '{text}' ends early")
        if token == "!":
            take()
            return ("not", primary())
        if token == "(":
            take()
            node = disjunction()
            if peek() != ")":
                raise CheckError(f"function '{text}' has an unclosed parenthesis")
            take()
        elif token in "01":
            node = ("const", int(take()))
        elif re.match(r"[A-Za-z_]", token):
            node = ("name", take())
        else:
            raise CheckError(f"function '{text}' has '{token}' where an operand belongs")
        while peek() == "'":
            take()
            node = ("not", node)
        return node

    def exclusive():
        node = primary()
        while peek() == "^":
            take()
            node = ("xor", node, primary())
        return node

    def conjunction():
        node = exclusive()
        while peek() is not None and peek() not in ("+", "|", ")"):
            if peek() in ("*", "&"):
                take()
            node = ("and", node, exclusive())
        return node

    def disjunction():
        node = conjunction()
        while peek() in ("+", "|"):
            take()
            node = ("or", node, conjunction())
        return node

    tree = disjunction()
    if index != len(tokens):
        raise CheckError(f"function '{text}' has '{tokens[index]}' left over")
    return tree


def evaluate(tree, values):
    kind = tree[0]
    if kind == "const":
        return tree[1]
    if kind == "name":
        if tree[1] not in values:
            raise CheckError(f"function uses {tree[1]}, which is no pin or state of the cell")
        return values[tree[1]]
    if kind == "not":
        return 1 - evaluate(tree[1], values)
    left, right = evaluate(tree[1], values), evaluate(tree[2], values)
    return {"and": left & right, "or": left | right, "xor": left ^ right}[kind]


# ============================================================================
# Cell descriptions
# ============================================================================
class Cell:
    def __init__(self, name):
        self.name = name
        self.inputs = []
        self.outputs = []
        self.functions = {}
        self.state = None
        self.problem = ""

    @property
    def sequential(self):
        return self.state is not None


def describe_cell(group):
    cell = Cell(group.args[0])
    try:
        unsupported = [g.kind for g in group.groups if g.kind in UNSUPPORTED_GROUPS]
        if unsupported:
            raise CheckError("unsupported groups " + " ".join(sorted(set(unsupported))))
        states = [g for g in group.groups if g.kind in STATE_GROUPS]
        if len(states) > 1:
            raise CheckError(f"{len(states)} state groups")
        if states:
            cell.state = states[0]
            known = STATE_ATTRIBUTES.get(cell.state.kind)
            if known is not None:
                unknown = sorted(set(cell.state.attributes) - known)
                if unknown:
                    raise CheckError(f"{cell.state.kind} attributes not understood: "
                                     + " ".join(unknown))
        for pin, name in ((pin, name) for pin in group.children("pin") for name in pin.args):
            direction = pin.attributes.get("direction")
            if direction == "input":
                cell.inputs.append(name)
            elif direction == "output":
                cell.outputs.append(name)
                if "three_state" in pin.attributes:
                    raise CheckError(f"output {name} is three-state")
                function = pin.attributes.get("function", pin.attributes.get("state_function"))
                if function is None:
                    raise CheckError(f"output {name} has no function")
                cell.functions[name] = parse_function(function)
            elif direction != "internal":
                raise CheckError(f"pin {name} has direction {direction}")
        if not cell.outputs:
            raise CheckError("no output pin")
    except CheckError as error:
        cell.problem = str(error)
    return cell


def liberty_cells():
    cells = {}
    for name in run_gls.CELL_LIBS:
        library = parse_liberty(run_gls.LIB_DIR / name)
        for group in library.children("cell"):
            if len(group.args) != 1:
                raise CheckError(f"{name}: cell group at line {group.line} without one name")
            cells[group.args[0]] = describe_cell(group)
    return cells


def verilog_ports():
    """Input and output ports of every module in the ASAP7 Verilog models."""
    ports = {}
    for path in run_gls.CELL_MODELS:
        text = path.read_text()
        for match in re.finditer(r"^\s*module\s+(\w+)\s*\(.*?\);(.*?)^\s*endmodule",
                                 text, re.M | re.S):
            name, body = match.groups()
            directions = {"input": [], "output": []}
            for declaration in re.finditer(r"^\s*(input|output)\s+([^;]*);", body, re.M):
                directions[declaration.group(1)] += [
                    port.strip() for port in declaration.group(2).split(",")]
            ports[name] = (directions["input"], directions["output"])
    return ports


def dont_use_patterns():
    """Cell patterns that synthesis keeps out of its netlists, as syn/synth.sh gives them."""
    match = re.search(r"^for cell in (.*?); do\s*\n\s*dont_use\+=", SYNTH_SCRIPT.read_text(),
                      re.M)
    if match is None:
        raise CheckError(f"no dont_use list found in {SYNTH_SCRIPT.relative_to(ROOT)}")
    return shlex.split(match.group(1))


def netlist_counts(paths):
    counts = {}
    instance = re.compile(r"^\s+(\w+_ASAP7_75t_[A-Z]+)\s+\S+\s*\(", re.M)
    for path in paths:
        for match in instance.finditer(Path(path).read_text()):
            counts[match.group(1)] = counts.get(match.group(1), 0) + 1
    return counts


# ============================================================================
# Stimulus
# ============================================================================
def stimulus(cell):
    """Input vectors in order, bit i of a vector driving input i.

    A combinational cell gets every vector. A sequential cell gets a seeded
    walk of single-input toggles, and compare() then proves that every event
    from every state the walk reached was applied.
    """
    width = len(cell.inputs)
    if not cell.sequential:
        return list(range(1 << width))
    walk = random.Random(cell.name)
    vectors = [0]
    for _step in range(WALK_STEPS_PER_EVENT * width << width):
        vectors.append(vectors[-1] ^ (1 << walk.randrange(width)))
    return vectors


def write_bench(path, cell, vectors):
    # a tie cell has no input, so its bench drives one unconnected bit
    inputs, outputs = max(len(cell.inputs), 1), len(cell.outputs)
    lines = ["`timescale 1ns / 1ps", "", "module ofg_cell_bench;", "",
             f"  localparam STEPS   = {len(vectors)};",
             f"  localparam INPUTS  = {inputs};",
             f"  localparam OUTPUTS = {outputs};", "",
             "  reg  [INPUTS-1:0]  drive;",
             "  wire [OUTPUTS-1:0] sense;",
             "  reg  [INPUTS-1:0]  vectors [0:STEPS-1];",
             "  integer step;", "",
             f"  {cell.name}_netlist u_cell ("]
    pins = [f"      .{pin}(drive[{bit}])" for bit, pin in enumerate(cell.inputs)]
    pins += [f"      .{pin}(sense[{bit}])" for bit, pin in enumerate(cell.outputs)]
    lines += [",\n".join(pins), "  );", ""]
    # Inputs leave X at 1 ns rather than at time zero, so no always block of
    # either model can miss its first edge in the time-zero race.
    lines += ["  initial begin",
              f"    $readmemb(\"{path.with_suffix('.mem').name}\", vectors);",
              "    for (step = 0; step < STEPS; step = step + 1) begin",
              "      #1 drive = vectors[step];",
              "      #1 $display(\"S %0d %b\", step, sense);",
              "    end",
              "    $display(\"DONE\");",
              "    $finish;",
              "  end", "", "endmodule"]
    path.write_text("\n".join(lines) + "\n")
    path.with_suffix(".mem").write_text("".join(f"{vector:0{inputs}b}\n" for vector in vectors))


def simulate(out_dir, label, sources, steps, outputs):
    """Output values per step, as strings of 0, 1, x and z in output order."""
    image = out_dir / f"{label}.vvp"
    log = out_dir / f"{label}.log"
    built = subprocess.run(["iverilog", "-g2005", "-o", str(image), "-s", "ofg_cell_bench"]
                           + [str(source) for source in sources],
                           stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if built.returncode != 0:
        log.write_text(built.stdout)
        raise CheckError(f"iverilog failed on the {label} model, see {log}")
    run = subprocess.run(["vvp", "-n", str(image)], cwd=out_dir, stdout=subprocess.PIPE,
                         stderr=subprocess.STDOUT, text=True, timeout=600)
    log.write_text(built.stdout + run.stdout)
    values = {}
    for line in run.stdout.splitlines():
        match = re.fullmatch(r"S (\d+) ([01xzXZ]+)", line.strip())
        if match and len(match.group(2)) == outputs:
            values[int(match.group(1))] = match.group(2).lower()[::-1]
    if run.returncode != 0 or "DONE" not in run.stdout or sorted(values) != list(range(steps)):
        raise CheckError(f"{label} simulation did not finish, see {log}")
    return [values[step] for step in range(steps)]


# ============================================================================
# Comparison
# ============================================================================
def describe_vector(cell, vector):
    return " ".join(f"{pin}={(vector >> bit) & 1}" for bit, pin in enumerate(cell.inputs))


def describe_outputs(cell, values):
    return " ".join(f"{pin}={value}" for pin, value in zip(cell.outputs, values))


def both_active_values(cell, vector):
    """Outputs the Liberty gives while clear and preset are both asserted, or None."""
    state = cell.state
    if state is None or "clear" not in state.attributes or "preset" not in state.attributes:
        return None
    pins = {pin: (vector >> bit) & 1 for bit, pin in enumerate(cell.inputs)}
    if not (evaluate(parse_function(state.attributes["clear"]), pins)
            and evaluate(parse_function(state.attributes["preset"]), pins)):
        return None
    values = dict(pins)
    for node, attribute in zip(state.args, ("clear_preset_var1", "clear_preset_var2")):
        setting = state.attributes.get(attribute)
        if setting not in ("L", "H"):
            raise CheckError(f"{attribute} {setting} of {state.kind} is not modelled")
        values[node] = 1 if setting == "H" else 0
    return "".join(str(evaluate(cell.functions[pin], values)) for pin in cell.outputs)


def compare(cell, vectors, reference, functional):
    """Failure cases as (stimulus, expected, seen), and the note of a passing cell."""
    cases = []

    def record(step, source, expected, seen):
        # the last few inputs applied, ending with the event under test
        history = describe_vector(cell, vectors[max(step - HISTORY_STEPS, 0)])
        for before, after in zip(vectors[max(step - HISTORY_STEPS, 0):step],
                                 vectors[max(step - HISTORY_STEPS, 0) + 1:step + 1]):
            bit = (before ^ after).bit_length() - 1
            history += f", {cell.inputs[bit]}={(after >> bit) & 1}"
        cases.append((history, f"{describe_outputs(cell, expected)} ({source})",
                      describe_outputs(cell, seen)))

    if not cell.sequential:
        for step, vector in enumerate(vectors):
            values = {pin: (vector >> bit) & 1 for bit, pin in enumerate(cell.inputs)}
            liberty = "".join(str(evaluate(cell.functions[pin], values)) for pin in cell.outputs)
            if reference[step] != liberty:
                cases.append((describe_vector(cell, vector),
                              f"{describe_outputs(cell, liberty)} (Liberty function)",
                              f"{describe_outputs(cell, reference[step])} (Verilog model)"))
            elif functional[step] != liberty:
                cases.append((describe_vector(cell, vector),
                              f"{describe_outputs(cell, liberty)} (Verilog model)",
                              describe_outputs(cell, functional[step])))
        return cases, f"{len(vectors)} vectors"

    # Steps before the Verilog model first leaves X are power-up and are not
    # compared, except against the Liberty while clear and preset are both asserted.
    events, reached = set(), set()
    both_active = 0
    defined = False
    for step, vector in enumerate(vectors):
        expected, seen = reference[step], functional[step]
        liberty = both_active_values(cell, vector)
        if liberty is not None:
            both_active += 1
            if seen != liberty:
                record(step, "Liberty clear_preset_var", liberty, seen)
        if not defined:
            defined = all(value in "01" for value in expected)
            if not defined:
                continue
        elif any(value not in "01" for value in expected):
            record(step, "Verilog model went unknown", expected, seen)
            continue
        # a step already recorded against the Liberty is not recorded twice
        if seen != expected and (liberty is None or seen == liberty):
            record(step, "Verilog model", expected, seen)
        reached.add((expected, vector))
        if step + 1 < len(vectors):
            events.add((expected, vector, vectors[step + 1] ^ vector))
    if not defined:
        raise CheckError("the Verilog model never left X")
    missing = [(outputs, vector, 1 << bit) for outputs, vector in sorted(reached)
               for bit in range(len(cell.inputs))
               if (outputs, vector, 1 << bit) not in events]
    if missing:
        outputs, vector, toggle = missing[0]
        raise CheckError(f"{len(missing)} events untested, first "
                         f"{cell.inputs[toggle.bit_length() - 1]} toggling from "
                         f"{describe_vector(cell, vector)} {describe_outputs(cell, outputs)}")
    note = f"{len(events)} events from {len(reached)} states in {len(vectors)} steps"
    if both_active:
        note += f", {both_active} steps with clear and preset both asserted"
    return cases, note


# ============================================================================
# One cell
# ============================================================================
def check_cell(cell, models, build):
    out_dir = build / cell.name
    out_dir.mkdir(parents=True, exist_ok=True)
    try:
        if cell.problem:
            raise CheckError(f"Liberty: {cell.problem}")
        if cell.name not in models:
            raise CheckError("no ASAP7 Verilog model")
        model_inputs, model_outputs = models[cell.name]
        if sorted(model_inputs) != sorted(cell.inputs) or \
                sorted(model_outputs) != sorted(cell.outputs):
            raise CheckError(f"Verilog ports {model_inputs} {model_outputs} differ from "
                             f"Liberty pins {cell.inputs} {cell.outputs}")

        # Netlist of one cell, through the smoke model's own conversion
        netlist = out_dir / f"{cell.name}_netlist.v"
        ports = cell.inputs + cell.outputs
        lines = [f"module {cell.name}_netlist ({', '.join(ports)});"]
        lines += [f"  input {pin};" for pin in cell.inputs]
        lines += [f"  output {pin};" for pin in cell.outputs]
        lines.append(f"  {cell.name} u_cell (" + ", ".join(f".{pin}({pin})" for pin in ports)
                     + ");")
        lines.append("endmodule")
        netlist.write_text("\n".join(lines) + "\n")
        try:
            functional = run_gls.functional_netlist(cell.name, out_dir)
        except subprocess.CalledProcessError:
            log = (out_dir / "functional.log").read_text().strip().splitlines()
            raise CheckError("functional model not built: " + (log[-1] if log else "no log"))
        if re.search(rf"^\s*{cell.name}\s", functional.read_text(), re.M):
            raise CheckError("Yosys read no function for the cell, so the functional "
                             "netlist keeps its instance")

        vectors = stimulus(cell)
        bench = out_dir / "bench.v"
        write_bench(bench, cell, vectors)
        reference = simulate(out_dir, "reference", [bench, netlist] + run_gls.CELL_MODELS,
                             len(vectors), len(cell.outputs))
        converted = simulate(out_dir, "functional", [bench, functional], len(vectors),
                             len(cell.outputs))
        cases, note = compare(cell, vectors, reference, converted)
    except (CheckError, OSError, subprocess.SubprocessError) as error:
        return False, str(error), []
    if cases:
        return False, f"{len(cases)} mismatches", cases
    return True, note, []


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build/gls/cells"))
    parser.add_argument("--netlists", nargs="*", default=[],
                        help="check the cell types of these netlists only")
    parser.add_argument("--all", action="store_true",
                        help="check dont_use cells of the libraries too")
    parser.add_argument("--cells", nargs="*", default=[], help="check these cells only")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    try:
        cells = liberty_cells()
        models = verilog_ports()
        counts = netlist_counts(args.netlists)
        if args.cells:
            names = args.cells
        elif args.netlists:
            names = sorted(counts)
        else:
            excluded = [] if args.all else dont_use_patterns()
            names = sorted(name for name in cells
                           if not any(fnmatch.fnmatchcase(name, pattern) for pattern in excluded))
    except (CheckError, OSError) as error:
        print(f"FAIL   cells:: {error}")
        print("0 passed, 1 failed")
        return 1
    if not names:
        print("FAIL   cells:: no cell to check")
        print("0 passed, 1 failed")
        return 1

    def run(name):
        if name not in cells:
            return False, "not a cell of the Liberty files", []
        return check_cell(cells[name], models, build)

    passed = 0
    with ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        for name, (ok, note, cases) in zip(names, pool.map(run, names)):
            if name in counts:
                note = f"{counts[name]} instances, {note}"
            print(f"{'PASS' if ok else 'FAIL':6} cells::{name} {note}", flush=True)
            for stimulus_text, expected, seen in cases[:SHOWN_CASES]:
                print(f"         {stimulus_text}: expected {expected}, seen {seen}")
            passed += ok
    print(f"{passed} passed, {len(names) - passed} failed")
    return 0 if passed == len(names) else 1


if __name__ == "__main__":
    sys.exit(main())
