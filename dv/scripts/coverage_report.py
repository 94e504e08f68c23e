#!/usr/bin/env python3
"""Line, branch and toggle coverage of each RTL file from a merged Verilator coverage file."""

import argparse
import collections
import re
import sys

# A point whose line holds an assertion, a property or sequence, or an assertion's action is
# left out of every figure, and so is every point between `ifndef SYNTHESIS and its `endif, where
# the RTL keeps the shadow models and counters that only its assertions read
ASSERTION = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|endsequence)\b|"
                       r"\$(error|fatal|warning|info)\b")

# Table of the verification plan that lists the points no test can reach
EXCLUSION_TABLE = "coverage-exclusions"


def read_points(path):
    """Yield (fields, count) for every point of a Verilator coverage file, failing on any other line."""
    with open(path, encoding="latin-1") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if line.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line: {line[:120]!r}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                name, _, value = item.partition("\x02")
                fields[name] = value
            for name in ("f", "l", "t"):
                if name not in fields:
                    raise ValueError(f"{path}:{number}: point without its '{name}' field")
            yield fields, int(match.group(2))


def rtl_path(name):
    """The path from rtl/ on, or None for a file outside the RTL."""
    index = name.rfind("rtl/")
    if index < 0 or (index > 0 and name[index - 1] != "/"):
        return None
    return name[index:]


def assertion_lines(lines):
    """Line numbers of a file that hold assertion code."""
    marked = set()
    stack = []
    for number, text in enumerate(lines, 1):
        word = text.strip()
        if re.match(r"`if(n)?def\b", word):
            stack.append((number, word.split("//")[0].split() == ["`ifndef", "SYNTHESIS"]))
        elif word.startswith("`endif"):
            if not stack:
                raise ValueError(f"`endif without `ifdef at line {number}")
            start, checks = stack.pop()
            if checks:
                marked.update(range(start, number + 1))
        if ASSERTION.search(text.split("//")[0]):
            marked.add(number)
    return marked


def code(text):
    """A source line without its comment and with its blanks collapsed."""
    return " ".join(text.split("//")[0].split())


def read_table(plan, name):
    """Rows of the list-table with the given :name: in a reStructuredText file, header row left out."""
    with open(plan, encoding="utf-8") as document:
        lines = document.read().split("\n")
    start = next((i for i, line in enumerate(lines) if line.strip() == f":name: {name}"), None)
    if start is None:
        raise ValueError(f"{plan}: no list-table named {name}")
    rows = []
    for line in lines[start + 1:]:
        if line and not line[0].isspace():
            break
        text = line.strip()
        if text.startswith("* - "):
            rows.append([text[4:]])
        elif text.startswith("- ") and rows:
            rows[-1].append(text[2:])
        elif text and rows and not text.startswith(":"):
            rows[-1][-1] += " " + text
    return [[cell.strip().strip("`") for cell in row] for row in rows[1:]]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("merged", help="coverage file written by verilator_coverage --write")
    parser.add_argument("--root", required=True, help="repository root, for the RTL sources")
    parser.add_argument("--plan", required=True, help="verification plan holding the exclusion table")
    parser.add_argument("--files", required=True, help="file list of the RTL, every file of which needs points")
    parser.add_argument("--target", type=float, default=90.0, help="line and branch target in percent")
    args = parser.parse_args()

    # Merge the points of every instance and testbench by source position
    hits = {}
    for fields, count in read_points(args.merged):
        path = rtl_path(fields["f"])
        kind = fields["t"]
        if path is None or kind not in ("line", "branch", "toggle"):
            continue
        key = (path, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
        hits[key] = max(hits.get(key, 0), count)
    if not hits:
        print("coverage: FAIL, no RTL coverage point in " + args.merged)
        return 1

    # Drop the points of assertion code
    sources = {}
    checks = {}
    excluded = collections.Counter()
    for key in list(hits):
        path, line, _, kind, _ = key
        if path not in sources:
            with open(f"{args.root}/{path}", encoding="utf-8") as source:
                sources[path] = source.read().split("\n")
            checks[path] = assertion_lines(sources[path])
        if kind != "toggle" and line in checks[path]:
            excluded[path] += 1
            del hits[key]

    # Take the points that the plan lists as unreachable out of the figures
    exclusions = {}
    failed = False
    for row in read_table(args.plan, EXCLUSION_TABLE):
        if len(row) != 4 or not row[3]:
            print(f"coverage: FAIL, exclusion row without four cells and a reason: {row}")
            failed = True
            continue
        exclusions.setdefault((row[0], row[1], code(row[2])), [row[3], 0])
    unreachable = collections.defaultdict(list)
    for key, count in list(hits.items()):
        path, line, column, kind, comment = key
        if kind == "toggle" or count > 0:
            continue
        text = code(sources[path][line - 1]) if 0 < line <= len(sources[path]) else ""
        entry = exclusions.get((path, f"{kind} {comment}", text))
        if entry:
            entry[1] += 1
            unreachable[path].append((line, column, kind, comment, text, entry[0]))
            del hits[key]

    # Count hit and total points per file and kind
    totals = collections.defaultdict(collections.Counter)
    missed = collections.defaultdict(list)
    for (path, line, column, kind, comment), count in sorted(hits.items()):
        totals[path][kind + "_total"] += 1
        if count > 0:
            totals[path][kind + "_hit"] += 1
        elif kind != "toggle":
            missed[path].append((line, column, kind, comment))

    def share(counts, kind):
        total = counts[kind + "_total"]
        return 100.0 * counts[kind + "_hit"] / total if total else None

    def cell(counts, kind):
        value = share(counts, kind)
        if value is None:
            return f"{'-':>21}"
        return f"{counts[kind + '_hit']:>7}/{counts[kind + '_total']:<7} {value:5.1f}%"

    print("Line and branch points of assertion code, and those that the plan lists as unreachable, are left out")
    print(f"{'RTL file':<32} {'lines':>21} {'branches':>21} {'toggles':>21} {'assertion':>10} {'unreachable':>12}")
    below = []
    for path in sorted(totals):
        counts = totals[path]
        print(f"{path:<32} {cell(counts, 'line')} {cell(counts, 'branch')} {cell(counts, 'toggle')} "
              f"{excluded[path]:>10} {len(unreachable[path]):>12}")
        lines, branches = share(counts, "line"), share(counts, "branch")
        if (lines is not None and lines < args.target) or (branches is not None and branches < args.target):
            below.append(path)
    whole = collections.Counter()
    for counts in totals.values():
        whole.update(counts)
    print(f"{'all':<32} {cell(whole, 'line')} {cell(whole, 'branch')} {cell(whole, 'toggle')} "
          f"{sum(excluded.values()):>10} {sum(len(points) for points in unreachable.values()):>12}")
    failed = failed or bool(below)

    # Check that every file of the RTL list took part
    with open(args.files, encoding="utf-8") as listing:
        listed = [rtl_path(line.strip()) for line in listing if line.strip().endswith(".sv")]
    absent = [path for path in listed if path and path not in sources and "_pkg" not in path]
    for path in absent:
        print(f"coverage: FAIL, no coverage point of {path} in any run")
    failed = failed or bool(absent)

    # List the points left unreached, those without a reason in the plan first
    print("\nMissed line and branch points that the plan does not list (file:line:column kind comment)")
    unlisted = 0
    for path in sorted(missed):
        for line, column, kind, comment in missed[path]:
            text = code(sources[path][line - 1]) if 0 < line <= len(sources[path]) else ""
            unlisted += 1
            print(f"  {path}:{line}:{column} {kind} {comment} [{text[:70]}]")
    print("\nMissed points that the plan lists as unreachable")
    for path in sorted(unreachable):
        for line, column, kind, comment, text, reason in unreachable[path]:
            print(f"  {path}:{line}:{column} {kind} {comment} [{text[:50]}] {reason[:50]}")
    stale = [key for key, (_, used) in exclusions.items() if used == 0]
    for path, point, text in stale:
        print(f"coverage: FAIL, exclusion matches no missed point: {path} {point} [{text}]")

    print(f"\ncoverage: {len(below)} of {len(totals)} RTL files below {args.target:.0f}% of lines or branches, "
          f"{unlisted} missed points not listed in the plan, {len(stale)} stale exclusions")
    return 1 if failed or unlisted or stale else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError) as error:
        print(f"coverage: FAIL, {error}")
        sys.exit(1)
