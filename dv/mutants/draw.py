#!/usr/bin/env python3
# ============================================================================
# draw.py
# Draws mutant lines for one unit with shuf
# ============================================================================

import argparse
import csv
import re
import subprocess
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "note"]

# one-line fault operators, tried in this order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"\(!", "("),
    (r"~", ""),
]

CONTROL = re.compile(r"valid|ready|state|busy|full|empty|count|credit|stall|done|if \(|case")
SKIP = re.compile(r"^\s*(//|`|input|output|wire|reg|localparam|parameter|module|endmodule|end\b|begin\b|\)|\.)")


def candidates(unit):
    rows = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.v")):
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if SKIP.match(text) or not text.strip():
                continue
            body = text.split("//")[0]
            for pattern, _ in OPERATORS:
                if re.search(pattern, body):
                    rows.append((path.relative_to(ROOT), number, text))
                    break
    return rows


def shuffled(items, seed):
    # shuf keeps the draw reproducible from its seed
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            stdout=subprocess.PIPE, check=True).stdout
    lines = "\n".join(str(i) for i in range(len(items))) + "\n"
    with tempfile.NamedTemporaryFile() as seed_file:
        seed_file.write(source)
        seed_file.flush()
        out = subprocess.run(["shuf", f"--random-source={seed_file.name}"], input=lines,
                             stdout=subprocess.PIPE, text=True, check=True).stdout
    return [items[int(i)] for i in out.split()]


def mutate(text):
    body, sep, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        if re.search(pattern, body):
            return re.sub(pattern, replacement, body, count=1) + sep + comment
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit", nargs="?")
    parser.add_argument("--test")
    parser.add_argument("--count", type=int, default=3)
    parser.add_argument("--kinds", default="",
                        help="c or d per pick, for example cdd; alternates from c when empty")
    parser.add_argument("--prune", action="store_true",
                        help="drop rows whose line is gone before drawing")
    parser.add_argument("--seed", default="ofg")
    args = parser.parse_args()
    if args.unit and not args.test:
        parser.error("a draw needs --test")

    rows = []
    if TABLE.exists():
        with open(TABLE) as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    if args.prune:
        kept = []
        for row in rows:
            path = ROOT / row["file"]
            text = path.read_text().splitlines() if path.exists() else []
            if any(line.strip() == row["old"] for line in text):
                kept.append(row)
            else:
                print(f"{row['id']} leaves the table, its line is gone")
        rows = kept
    taken = {(row["file"], row["old"]) for row in rows}

    pool = shuffled(candidates(args.unit), f"{args.seed}-{args.unit}") if args.unit else []
    control = [c for c in pool if CONTROL.search(c[2])]
    data = [c for c in pool if not CONTROL.search(c[2])]
    kinds = args.kinds or "cd" * args.count
    picks = []
    for index in range(args.count if args.unit else 0):
        source = control if kinds[index % len(kinds)] == "c" else data
        source = source or control or data
        while source:
            path, number, text = source.pop(0)
            if (str(path), text.strip()) not in taken:
                picks.append((path, number, text, "control" if CONTROL.search(text) else "data"))
                break

    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for path, number, text, kind in picks:
        rows.append(dict(id=f"M{next_id:02d}", unit=args.unit, file=str(path), line=number, kind=kind,
                         old=text.strip(), new=mutate(text).strip(), test=args.test,
                         note="deliberate test bug"))
        next_id += 1

    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
