#!/usr/bin/env python3
"""Check a merged Verilator coverage database against the line, branch and cover point figures."""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict


def read_points(path):
    points = []
    for raw in open(path):
        line = raw.split("#", 1)[0].strip()
        if line:
            points.append(line.split()[0])
    return points


def read_exclusions(path):
    rules = []
    for number, raw in enumerate(open(path), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            sys.exit(f"{path}:{number}: an exclusion needs a file, a range and a reason")
        rules.append((fields[0], fields[1], fields[2]))
    return rules


def excluded_lines(path, rules, text):
    """Lines of one RTL file that the rules exclude, with the reason for each."""
    lines = {}
    for pattern, span, reason in rules:
        if not fnmatch.fnmatch(path, pattern):
            continue
        if span == "all":
            first, last = 1, len(text)
        elif span.startswith("from:"):
            marker = "// " + span[len("from:"):]
            hits = [i for i, t in enumerate(text, 1) if marker in t]
            if not hits:
                continue
            first, last = hits[0], len(text)
        elif re.fullmatch(r"\d+(-\d+)?", span):
            bounds = [int(v) for v in span.split("-")]
            first, last = bounds[0], bounds[-1]
        else:
            sys.exit(f"unknown exclusion range {span!r} for {pattern}")
        for i in range(first, last + 1):
            lines.setdefault(i, reason)
    return lines


def parse(path):
    points = defaultdict(int)
    with open(path, errors="replace") as data:
        for raw in data:
            if not raw.startswith("C '"):
                continue
            body, count = raw.rstrip().rsplit("' ", 1)
            fields = {}
            for item in body[3:].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            key = (fields.get("f", ""), int(fields.get("l", "0") or 0), fields.get("n", ""),
                   fields.get("t", ""), fields.get("o", ""), fields.get("h", ""))
            points[key] += int(count)
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--rtl", required=True, help="file list of the RTL")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--min", type=float, required=True)
    args = parser.parse_args()

    rtl = [l.strip() for l in open(args.rtl) if l.strip() and not l.startswith("#")]
    rules = read_exclusions(args.exclude)
    raw = parse(args.data)
    if not raw:
        sys.exit(f"coverage: no coverage points in {args.data}")

    # Points of one source location are merged over every instance.
    merged = defaultdict(int)
    users = defaultdict(int)
    for (fname, line, col, kind, comment, hier), count in raw.items():
        if kind in ("line", "branch"):
            key = (fname, line, col, kind, comment)
            merged[key] += count
        elif kind in ("user", "covergroup"):
            users[hier.split(".")[-1] if kind == "user" else hier] += count

    ok = True
    totals = {"line": [0, 0], "branch": [0, 0]}
    skipped = 0
    print(f"{'unit':<24} {'lines':>14} {'branches':>14}")
    for path in rtl:
        text = open(path).read().splitlines()
        excluded = excluded_lines(path, rules, text)
        figures = {"line": [0, 0], "branch": [0, 0]}
        for (fname, line, col, kind, comment), count in merged.items():
            if fname != path:
                continue
            if line in excluded:
                skipped += 1
                continue
            figures[kind][1] += 1
            figures[kind][0] += count > 0
        if figures["line"][1] + figures["branch"][1] == 0:
            continue
        cells = []
        for kind in ("line", "branch"):
            hit, total = figures[kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{hit}/{total} {100.0 * hit / total:5.1f}%" if total else "-")
        name = path.rsplit("/", 1)[-1].removesuffix(".sv")
        print(f"{name:<24} {cells[0]:>14} {cells[1]:>14}")

    for kind in ("line", "branch"):
        hit, total = totals[kind]
        share = 100.0 * hit / total if total else 0.0
        status = "met" if share >= args.min else "MISSED"
        if share < args.min:
            ok = False
        print(f"COVERAGE {kind}: {hit}/{total} = {share:.1f}% (requirement {args.min:.0f}%) {status}")
    print(f"coverage: {skipped} points excluded by {args.exclude}")

    missed = []
    for name in read_points(args.points):
        if name not in users:
            missed.append(f"{name} (not in the database)")
        elif users[name] == 0:
            missed.append(name)
    expected = len(read_points(args.points))
    print(f"COVERAGE cover points: {expected - len(missed)}/{expected} hit")
    for name in missed:
        print(f"MISSED cover point {name}")
    if missed:
        ok = False
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
