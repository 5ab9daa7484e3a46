#!/usr/bin/env python3
# ============================================================================
# share_modules.py
# Merges identical module instances before synthesis
# ============================================================================

import argparse
import hashlib
import json
import re
import sys
from collections import Counter, defaultdict

CELL = re.compile(r"^  cell (\\\S+) (\S+)$")
PRIVATE_CELL = re.compile(r"^(  cell \S+ )\$\S*$")
NUMBERED = re.compile(r"\$(\d+)")
PORT = re.compile(r"^  wire (?:width (\d+) )?(?:input|output|inout) \d+ \\(\S+)$")

# smallest shared module, in lines of elaborated netlist, that keeps its hierarchy
MIN_LINES = 10000


# ----------------------------------------------------------------------------
# RTLIL reading
# ----------------------------------------------------------------------------
def modules(path):
    """Yields (name, attribute lines, body lines) for every module."""
    attributes = []
    name = None
    body = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if name is None:
                if line.startswith("attribute "):
                    attributes.append(line)
                elif line.startswith("module "):
                    name = line.split(" ", 1)[1]
                    body = []
                else:
                    attributes = []
            elif line == "end":
                yield name, attributes, body
                name = None
                attributes = []
            else:
                body.append(line)


def header(path):
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if line.startswith("autoidx "):
                return line
            if line.startswith(("module ", "attribute ")):
                break
    return ""


def base_name(name):
    return name.lstrip("\\").split("$", 1)[0]


def instance_path(name):
    parts = name.lstrip("\\").split("$", 1)
    return parts[1] if len(parts) > 1 else parts[0]


# ----------------------------------------------------------------------------
# Fingerprints
# ----------------------------------------------------------------------------
def scan(path):
    """Fingerprints every module body with its submodule types left out.

    Yosys numbers private names from one counter for the whole design, so each
    module's numbers are replaced by their order of first use before hashing.
    Private cell names are dropped because nothing refers to them and their
    numbering follows hash order.
    """
    info = {}
    order = []
    for name, attributes, body in modules(path):
        digest = hashlib.sha1()
        numbers = {}
        children = []
        ports = {}
        for line in body:
            port = PORT.match(line)
            if port:
                ports[port.group(2)] = int(port.group(1) or 1)
            cell = CELL.match(line)
            if cell:
                children.append(cell.group(1))
                line = "  cell \\<sub> " + cell.group(2)
            line = PRIVATE_CELL.sub(r"\1$", line)
            line = NUMBERED.sub(lambda m: "$" + str(numbers.setdefault(m.group(1), len(numbers))), line)
            digest.update(line.encode())
            digest.update(b"\n")
        blackbox = any(a.startswith("attribute \\blackbox") for a in attributes)
        info[name] = {
            "digest": digest.hexdigest(),
            "children": children,
            "ports": ports,
            "lines": len(body),
            "blackbox": blackbox,
        }
        order.append(name)
    return info, order


def keys(info):
    key = {}

    def resolve(name):
        if name in key:
            return key[name]
        entry = info[name]
        if entry["blackbox"]:
            key[name] = name
            return name
        parts = [base_name(name), entry["digest"]]
        for child in entry["children"]:
            parts.append(resolve(child) if child in info else child)
        key[name] = hashlib.sha1("\n".join(parts).encode()).hexdigest()
        return key[name]

    for name in info:
        resolve(name)
    return key


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("source")
    parser.add_argument("shared")
    parser.add_argument("plan")
    parser.add_argument("--top", required=True)
    parser.add_argument("--keep-units", action="store_true", help="keep every module under the top")
    args = parser.parse_args()

    info, order = scan(args.source)
    key = keys(info)
    top = "\\" + args.top

    # canonical names
    variants = defaultdict(list)
    representative = {}
    for name in order:
        if key[name] not in representative:
            representative[key[name]] = name
            variants[base_name(name)].append(key[name])
    canonical = {}
    for base, found in variants.items():
        for index, variant in enumerate(found):
            label = base if len(found) == 1 else f"{base}_v{index}"
            canonical[variant] = "\\" + label
    canonical[key[top]] = top

    # Hierarchy is kept where it saves work: a module used more than once
    # whose elaborated netlist, children included, is large. Small shared
    # modules are flattened, so their paths are mapped across the boundary.
    uses = Counter()
    for variant, name in representative.items():
        for child in info[name]["children"]:
            if child in info:
                uses[canonical[key[child]]] += 1
    size = {}

    def subtree(name):
        if name not in size:
            size[name] = info[name]["lines"] + sum(subtree(c) for c in info[name]["children"] if c in info)
        return size[name]

    direct = {canonical[key[c]] for c in info[top]["children"] if c in info}
    keep = sorted(
        canonical[variant].lstrip("\\")
        for variant, name in representative.items()
        if not info[name]["blackbox"]
        and name != top
        and (
            (uses[canonical[variant]] > 1 and subtree(name) >= MIN_LINES)
            or (args.keep_units and canonical[variant] in direct)
        )
    )

    # merged netlist
    written = set()
    with open(args.shared, "w", encoding="utf-8") as out:
        out.write(header(args.source))
        for name, attributes, body in modules(args.source):
            variant = key[name]
            if representative[variant] != name or variant in written:
                continue
            written.add(variant)
            for line in attributes:
                out.write(line + "\n")
            out.write(f"module {canonical[variant]}\n")
            for line in body:
                cell = CELL.match(line)
                if cell and cell.group(1) in info:
                    line = f"  cell {canonical[key[cell.group(1)]]} {cell.group(2)}"
                out.write(line + "\n")
            out.write("end\n")

    # plan for the report
    instances = []
    for name in order:
        if info[name]["blackbox"]:
            continue
        instances.append(
            {
                "path": instance_path(name),
                "definition": base_name(name),
                "ports": info[name]["ports"],
                "macros": [c.lstrip("\\") for c in info[name]["children"] if c in info and info[c]["blackbox"]],
            }
        )
    plan = {"keep": keep, "instances": instances}
    with open(args.plan, "w", encoding="utf-8") as out:
        json.dump(plan, out, indent=1)

    print(
        f"share_modules: {len(order)} modules elaborated, "
        f"{len(representative)} distinct, {len(keep)} kept as hierarchy"
    )
    return 0


if __name__ == "__main__":
    sys.exit(main())
