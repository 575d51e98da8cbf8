#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to mutants.tsv."""
import argparse
import csv
import re
import subprocess
from pathlib import Path

# Fixed operator list, tried in this order from a per-row starting point
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL = re.compile(
    r"valid|ready|state|ptr|pending|flush|stall|hit|_en\b|mode|busy|idle|full|"
    r"empty|kill|alive|count|redirect|commit|swap|sel|grant|req")
SKIP = re.compile(
    r"^\s*(//|input|output|logic|typedef|localparam|parameter|import|module|"
    r"end|begin|case|default|assert|assume|cover|a_|`)")

TABLE = Path(__file__).with_name("mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test", "waiver"]


def candidates(files):
    rows = []
    for name in files:
        in_assertions = False
        for number, text in enumerate(Path(name).read_text().splitlines(), 1):
            if "// ASSERTIONS" in text:
                in_assertions = True
            if in_assertions or SKIP.match(text) or "=" not in text:
                continue
            code = text.split("//")[0]
            if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                rows.append((name, number, code.rstrip()))
    return rows


def mutate(code, start):
    for step in range(len(OPERATORS)):
        pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        if re.search(pattern, code):
            return re.sub(pattern, replacement, code, count=1)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True, help="make target that must fail")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    existing = list(csv.DictReader(TABLE.open(), delimiter="\t")) if TABLE.exists() else []
    taken = {(row["file"], row["line"]) for row in existing}
    pool = [c for c in candidates(args.files) if (c[0], str(c[1])) not in taken]
    listing = "\n".join(f"{i}" for i in range(len(pool)))
    order = subprocess.run(["shuf"], input=listing, capture_output=True, text=True,
                           check=True).stdout.split()

    control_quota = args.count // 2
    picked = []
    for index in map(int, order):
        name, number, code = pool[index]
        is_control = bool(CONTROL.search(code))
        controls = sum(1 for p in picked if p[3] == "control")
        if is_control and controls >= control_quota + (args.count % 2):
            continue
        if not is_control and len(picked) - controls >= args.count - control_quota:
            continue
        picked.append((name, number, code, "control" if is_control else "data"))
        if len(picked) == args.count:
            break

    next_id = len(existing) + 1
    with TABLE.open("a", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        if not existing:
            writer.writeheader()
        for name, number, code, kind in picked:
            new = mutate(code, next_id)
            writer.writerow({"id": next_id, "unit": args.unit, "file": name, "line": number,
                             "class": kind, "old": code.strip(), "new": new.strip(),
                             "test": args.test, "waiver": ""})
            next_id += 1


if __name__ == "__main__":
    main()
