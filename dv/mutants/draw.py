"""Draws one-line RTL faults with shuf and appends them to mutants.tsv.

Rows already in the table stay. Each draw picks lines at random (shuf with a
fixed random source) across the unit folders, half of them in control logic,
and applies the first operator of OPERATORS that matches the line. A new row
expects to be killed until a run shows otherwise.
"""

import argparse
import csv
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "expect", "reason"]

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    ("eq-to-ne", r" == ", " != "),
    ("ne-to-eq", r" != ", " == "),
    ("and-to-or", r" && ", " || "),
    ("or-to-and", r" \|\| ", " && "),
    ("gt-to-ge", r" > ", " >= "),
    ("ge-to-gt", r" >= ", " > "),
    ("lt-to-gt", r" < ", " > "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r" \+ ", " - "),
    ("minus-to-plus", r" - ", " + "),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|ptr|pointer|credit|busy|last|first|flush|done|"
    r"error|err_|idle|commit|slot|head|tail|full|empty|pending|owner|stall|grant",
    re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|input|output|wire|reg|integer|genvar|module|endmodule)")


def candidates(units):
    rows = []
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.v")):
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                if SKIP.match(text) or "assert" in text:
                    continue
                code = text.split("//")[0]
                for name, pattern, replacement in OPERATORS:
                    if re.search(pattern, code):
                        new = code.replace(re.search(pattern, code).group(0), replacement, 1)
                        kind = "control" if CONTROL_WORDS.search(code) else "datapath"
                        rows.append((unit, str(path.relative_to(ROOT)), number, kind,
                                     text, new.rstrip() + text[len(code):]))
                        break
    return rows


def shuffled(items, seed):
    """Orders items with shuf, fed a random source made from the seed."""
    source = ROOT / "build" / "mutants-seed"
    source.write_bytes((seed + "\n").encode() * 20000)
    lines = "".join(f"{index}\n" for index in range(len(items)))
    result = subprocess.run(["shuf", f"--random-source={source}"], input=lines,
                            capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="perseus")
    parser.add_argument("--test", nargs="+", default=[],
                        help="unit=test pairs naming the catching test of each unit")
    args = parser.parse_args()
    (ROOT / "build").mkdir(exist_ok=True)

    tests = dict(pair.split("=", 1) for pair in args.test)
    existing = list(csv.DictReader((line for line in TABLE.open() if not line.startswith("#")), delimiter="\t")) if TABLE.exists() else []
    taken = {(row["file"], int(row["line"])) for row in existing}
    pool = [row for row in shuffled(candidates(args.units), args.seed)
            if (row[1], row[2]) not in taken]

    drawn = []
    for kind in ("control", "datapath"):
        want = args.count // 2 if kind == "control" else args.count - args.count // 2
        per_unit = {unit: [row for row in pool if row[0] == unit and row[3] == kind]
                    for unit in args.units}
        while want > 0 and any(per_unit.values()):
            for unit in args.units:
                if want > 0 and per_unit[unit]:
                    drawn.append(per_unit[unit].pop(0))
                    want -= 1

    next_id = 1 + max((int(row["id"][1:]) for row in existing), default=0)
    with TABLE.open("a", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        if not existing:
            handle.write("# Deliberate test bugs. Each row is applied to a copy of the RTL by "
                         "dv/mutants/run.py, never to the product.\n")
            writer.writeheader()
        for offset, (unit, path, line, kind, old, new) in enumerate(drawn):
            writer.writerow({"id": f"M{next_id + offset:02d}", "unit": unit, "file": path,
                             "line": line, "kind": kind, "old": old.strip(),
                             "new": new.strip(), "test": tests.get(unit, ""),
                             "expect": "killed", "reason": ""})
    print(f"drew {len(drawn)} mutants into {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
