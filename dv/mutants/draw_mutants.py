#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table.

Lines are drawn with shuf from a fixed random source, half from control logic and half from data
logic, and each drawn line gets the first operator of the fixed list that applies to it. Rows are
only ever appended: an existing table keeps its rows and comment lines, and the new draw skips the
lines whose text it holds, also those of removed rows ("# removed: FILE<tab>OLD TEXT<tab>REASON").
With --relocate alone, it moves every row to the line that now holds its statement instead.
"""

import argparse
import csv
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "notes"]
HEADER = ("# Deliberate test bugs. Each row is applied to a copy of the repository, never to\n"
          "# the product, and the named make target must fail on that copy.\n")

# Fixed operator list, tried in this order
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r" && ", " || "),
    ("or_to_and", r" \|\| ", " && "),
    ("bitand_to_bitor", r" & ", " | "),
    ("bitor_to_bitand", r" \| ", " & "),
    ("lt_to_le", r" < ", " <= "),
    ("gt_to_ge", r" > ", " >= "),
    ("plus_one_to_two", r"\+ 1\b", "+ 2"),
    ("minus_one_to_two", r"- 1\b", "- 2"),
    ("true_to_false", r"1'b1", "1'b0"),
    ("false_to_true", r"1'b0", "1'b1"),
    ("drop_not", r"!(?=[\w(])", ""),
    ("drop_invert", r"~(?=[\w(])", ""),
    ("negate_if", r"\bif \((.*)\) begin", r"if (!(\1)) begin"),
    ("stuck_register", r"^(\s*)(\w+_r)(\s*)<=\s*[^;]+;", r"\1\2\3<= \2;"),
]

# Control logic: conditions and the signals that steer (valid, ready, selects, states); the rest is
# data. A line that assigns and holds no condition is judged by its target.
CONTROL_WORDS = re.compile(
    r"valid|ready|grant|state|head|tail|issue|count|enable|busy|pending|squash|full|empty|ptr|"
    r"pointer|winner|urgent|want|recover|started|walk|quiesce|change|mode|hit|held|free|active|"
    r"idle|we\b|we\[|redirect|fresh|replay|done|freeze|err|keep|ended|hold|sel|take|accept|"
    r"match|ok\b|read|write|_re\b|re\[|stall|flush|order|in_flight|at_head|wrap|mask")
CONDITION = re.compile(r"\bif \(|\bcase\b|\belse\b|&&|\|\||[!=]=|\s[<>]\s|\s>=\s")
TARGET = re.compile(r"^\s*(?:assign\s+)?([\w.\[\]]+)\s*(?:<=|=|\+=|-=)[^=]")


def kind_of(text):
    target = TARGET.match(text)
    name = target.group(1) if target else text
    return "control" if CONDITION.search(text) or CONTROL_WORDS.search(name) else "data"


SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|localparam|parameter|typedef|"
                  r"logic|wire|genvar|function|endfunction|end\b|begin\b|for\b|\)|\()")


def candidate_lines(path):
    """Yield (line number, text) of lines outside the assertion section and declarations."""
    in_assertions = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if re.match(r"^\s*// Assertions", text):
            in_assertions = True
        if text.startswith("endmodule"):
            in_assertions = False
            continue
        if in_assertions or not text.strip() or SKIP.match(text):
            continue
        if "assert" in text or "$past" in text or "$error" in text:
            continue
        yield number, text


def mutate(text):
    for name, pattern, replacement in OPERATORS:
        new = re.sub(pattern, replacement, text, count=1)
        if new != text:
            return name, new
    return None, None


def shuffled(items, seed):
    """Shuffle items with shuf and a random source made from the seed text."""
    with tempfile.NamedTemporaryFile() as source:
        source.write((seed.encode() * 4096)[:1 << 16])
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"],
                                input="\n".join(items) + "\n", text=True, capture_output=True,
                                check=True)
    return result.stdout.splitlines()


def read_table():
    rows = []
    comments = HEADER
    if TABLE.exists():
        lines = TABLE.read_text().splitlines(keepends=True)
        comments = "".join(line for line in lines if line.startswith("#"))
        rows = list(csv.DictReader((line for line in lines if not line.startswith("#")),
                                   delimiter="\t"))
    return rows, comments


def write_table(rows, comments):
    with TABLE.open("w", newline="") as handle:
        handle.write(comments)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def relocate():
    """Point every row at the line that holds its statement now.

    A statement that left its file is looked for in every RTL file. Where it stands more than
    once, the row keeps its file if it can and takes the nearest line. A row whose statement is
    gone leaves the table with a "# removed:" line, so that a later draw replaces it.
    """
    rows, comments = read_table()
    sources = sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl").rglob("*.sv"))
    texts = {file: [line.strip() for line in (ROOT / file).read_text().splitlines()]
             for file in sources}
    kept = []
    for row in rows:
        line = int(row["line"])
        places = [(file, number + 1) for file in sources
                  for number, text in enumerate(texts[file]) if text == row["old"]]
        if not places:
            comments += f"# removed: {row['file']}\t{row['old']}\trow {row['id']}, line gone\n"
            print(f"draw_mutants: row {row['id']}: line gone from {row['file']}")
            continue
        same = [place for place in places if place[0] == row["file"]]
        file, number = min(same or places, key=lambda place: abs(place[1] - line))
        if (file, number) != (row["file"], line):
            print(f"draw_mutants: row {row['id']}: {row['file']}:{line} -> {file}:{number}")
        row["file"], row["line"] = file, str(number)
        kept.append(row)
    write_table(kept, comments)


def main():
    if sys.argv[1:] == ["--relocate"]:
        relocate()
        return

    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", action="append", nargs=3, metavar=("NAME", "TEST", "FILES"),
                        required=True, help="unit name, make target that must catch it, "
                        "comma-separated RTL files")
    parser.add_argument("--count", type=int, required=True, help="rows to add")
    parser.add_argument("--control", type=int, help="control rows among them (default half)")
    parser.add_argument("--seed", default="chojnice-bpu mutants", help="random source text")
    args = parser.parse_args()

    rows, comments = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    taken |= set(re.findall(r"^# removed: (\S+)\t([^\t]*)\t", comments, re.MULTILINE))

    pools = {"control": [], "data": []}
    for name, test, files in args.unit:
        for file in files.split(","):
            for number, text in candidate_lines(ROOT / file):
                operator, new = mutate(text)
                if operator is None or (file, text.strip()) in taken:
                    continue
                kind = kind_of(text)
                pools[kind].append("\t".join([name, file, str(number), kind, operator,
                                              text.strip(), new.strip(), test]))

    control_count = args.count // 2 if args.control is None else args.control
    drawn = shuffled(pools["control"], args.seed)[:control_count]
    drawn += shuffled(pools["data"], args.seed)[:args.count - len(drawn)]
    if len(drawn) < args.count:
        sys.exit(f"draw_mutants: only {len(drawn)} candidate lines for {args.count} rows")

    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    for entry in drawn:
        unit, file, line, kind, operator, old, new, test = entry.split("\t")
        rows.append(dict(id=str(next_id), unit=unit, file=file, line=line, kind=kind,
                         operator=operator, old=old, new=new, test=test, notes=""))
        next_id += 1
        print(f"draw_mutants: row {next_id - 1}: {file}:{line} {operator}")

    write_table(rows, comments)


if __name__ == "__main__":
    main()
