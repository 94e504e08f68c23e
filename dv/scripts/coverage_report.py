#!/usr/bin/env python3
"""Line, branch and toggle coverage of each RTL file from a merged Verilator coverage file."""

import argparse
import collections
import re
import sys

# A point whose line holds an assertion, a property or sequence, or an assertion's action is
# left out of every figure
ASSERTION = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|endsequence)\b|"
                       r"\$(error|fatal|warning|info)\b")


def read_points(path):
    """Yield (fields, count) for every point of a Verilator coverage file."""
    with open(path, encoding="latin-1") as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rsplit("' ", 1)
            fields = {}
            for item in key.split("\x01")[1:]:
                name, _, value = item.partition("\x02")
                fields[name] = value
            yield fields, int(count)


def rtl_path(name):
    """The path from rtl/ on, or None for a file outside the RTL."""
    index = name.rfind("rtl/")
    if index < 0 or (index > 0 and name[index - 1] != "/"):
        return None
    return name[index:]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("merged", help="coverage file written by verilator_coverage --write")
    parser.add_argument("--root", required=True, help="repository root, for the RTL sources")
    parser.add_argument("--target", type=float, default=90.0, help="line and branch target in percent")
    args = parser.parse_args()

    # Merge the points of every instance and testbench by source position
    hits = {}
    for fields, count in read_points(args.merged):
        path = rtl_path(fields.get("f", ""))
        kind = fields.get("t", "")
        if path is None or kind not in ("line", "branch", "toggle"):
            continue
        key = (path, int(fields.get("l", "0")), fields.get("n", ""), kind, fields.get("o", ""))
        hits[key] = max(hits.get(key, 0), count)
    if not hits:
        print("coverage: FAIL, no RTL coverage point in " + args.merged)
        return 1

    # Drop the points of assertion code
    sources = {}
    excluded = collections.Counter()
    for key in list(hits):
        path, line, _, kind, _ = key
        if kind == "toggle":
            continue
        if path not in sources:
            with open(f"{args.root}/{path}", encoding="utf-8") as source:
                sources[path] = source.read().split("\n")
        text = sources[path][line - 1] if 0 < line <= len(sources[path]) else ""
        if ASSERTION.search(text.split("//")[0]):
            excluded[path] += 1
            del hits[key]

    # Count hit and total points per file and kind
    totals = collections.defaultdict(lambda: collections.Counter())
    missed = collections.defaultdict(list)
    for (path, line, column, kind, comment), count in sorted(hits.items()):
        totals[path][kind + "_total"] += 1
        if count > 0:
            totals[path][kind + "_hit"] += 1
        elif kind != "toggle":
            missed[path].append(f"{line}:{column} {kind} {comment}")

    def share(counts, kind):
        total = counts[kind + "_total"]
        return 100.0 * counts[kind + "_hit"] / total if total else None

    def cell(counts, kind):
        value = share(counts, kind)
        if value is None:
            return f"{'-':>21}"
        return f"{counts[kind + '_hit']:>7}/{counts[kind + '_total']:<7} {value:5.1f}%"

    print(f"{'RTL file':<32} {'lines':>21} {'branches':>21} {'toggles':>21} {'assertion points left out':>26}")
    below = []
    for path in sorted(totals):
        counts = totals[path]
        print(f"{path:<32} {cell(counts, 'line')} {cell(counts, 'branch')} {cell(counts, 'toggle')} "
              f"{excluded[path]:>26}")
        lines, branches = share(counts, "line"), share(counts, "branch")
        if (lines is not None and lines < args.target) or (branches is not None and branches < args.target):
            below.append(path)
    whole = collections.Counter()
    for counts in totals.values():
        whole.update(counts)
    print(f"{'all':<32} {cell(whole, 'line')} {cell(whole, 'branch')} {cell(whole, 'toggle')} "
          f"{sum(excluded.values()):>26}")

    # List what each file below the target leaves uncovered
    for path in below:
        print(f"\n{path}: below {args.target:.0f}%, uncovered line and branch points (line:column kind comment)")
        for point in missed[path]:
            print("  " + point)
    print(f"\ncoverage: {len(below)} of {len(totals)} RTL files below {args.target:.0f}% of lines or branches")
    return 1 if below else 0


if __name__ == "__main__":
    sys.exit(main())
