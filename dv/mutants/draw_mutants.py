#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to the mutant table.

Lines are drawn with shuf from a fixed random source, half from control logic and half from
datapath logic, and each line gets the first operator of the fixed list that applies to it.
Rows already in the table are never redrawn; a later draw only adds rows.
"""

import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list, tried in this order on the drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " ~^ "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + 1", " + 2"),
    (" - 1", " - 2"),
    (" < ", " <= "),
    (" >= ", " > "),
    ("~", ""),
    ("!", ""),
]

# The table's own header is kept; this one starts a new table
DEFAULT_HEADER = [
    "# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL,\n",
    "# never to the product. Drawn by dv/mutants/draw_mutants.py; rows are only added.\n",
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|hold|flush|enable|_en\b|count|ptr|pointer|busy|pending|accept|reject|"
    r"release|lock|safe|isolat|expire|timer|grant|select|push|pop|credit|clear|start|done|mode"
)
LOGIC_LINE = re.compile(r"^\s*(assign\b|.*<=|.*\s=\s|if\s*\(|else if\s*\()")
SKIP_LINE = re.compile(r"^\s*(//|\*|import|localparam|parameter|typedef|input|output|logic\b|module|endmodule)")


def candidate_lines(files):
    """Return (kind, file, line number, text) for every line a fault can be planted on."""
    found = []
    for path in files:
        text = (ROOT / path).read_text().splitlines()
        for number, line in enumerate(text, start=1):
            if SKIP_LINE.match(line) or not LOGIC_LINE.match(line):
                continue
            if not any(old in line for old, _ in OPERATORS):
                continue
            kind = "control" if CONTROL_WORDS.search(line) else "data"
            found.append((kind, path, number, line))
    return found


def shuffled(items, seed):
    """Order items with shuf and a fixed random source so a draw can be repeated."""
    source = ROOT / "build" / "mutants" / f"random-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((str(seed) * 4096).encode())
    keys = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(
        ["shuf", f"--random-source={source}"], input=keys, capture_output=True, text=True, check=True
    )
    return [items[int(key)] for key in result.stdout.split()]


def mutate(line):
    for old, new in OPERATORS:
        position = line.find(old)
        if position >= 0:
            return old, new
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--files", nargs="+", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="test expected to catch the unit's faults")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kind", choices=["both", "control", "data"], default="both",
                        help="draw only one kind, to replace a row that left the table")
    args = parser.parse_args()

    rows = []
    header = DEFAULT_HEADER
    if TABLE.exists():
        text = TABLE.read_text().splitlines(keepends=True)
        header = [line for line in text if line.startswith("#")]
        rows = [row for row in csv.DictReader(
            (line for line in text if not line.startswith("#")), delimiter="\t")]
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1

    candidates = [item for item in candidate_lines(args.files) if (item[1], str(item[2])) not in taken]
    control = shuffled([item for item in candidates if item[0] == "control"], args.seed)
    data = shuffled([item for item in candidates if item[0] == "data"], args.seed + 1)
    if args.kind == "both":
        want_control = (args.count + 1) // 2
        picked = control[:want_control] + data[: args.count - min(want_control, len(control))]
    else:
        picked = (control if args.kind == "control" else data)[: args.count]
    if len(picked) < args.count:
        sys.exit(f"only {len(picked)} candidate lines in {args.unit}")

    for kind, path, number, line in picked:
        old, new = mutate(line)
        rows.append({
            "id": f"M{next_id:02d}", "unit": args.unit, "file": path, "line": str(number),
            "kind": kind, "old": line.strip(), "new": line.strip().replace(old, new, 1),
            "test": args.test,
        })
        next_id += 1

    with TABLE.open("w") as handle:
        handle.writelines(header)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
