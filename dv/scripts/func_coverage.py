#!/usr/bin/env python3
"""Merge the functional coverage bins that the harness prints ("fcov: BIN COUNT") over many logs."""

import argparse
import collections
import re
import sys

from coverage_report import read_table

# Table of the verification plan that lists the bins no test can hit
EXCLUSION_TABLE = "functional-exclusions"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("logs", nargs="+", help="harness logs")
    parser.add_argument("--plan", required=True, help="verification plan holding the exclusion table")
    args = parser.parse_args()

    # Sum every bin over the logs
    counts = collections.Counter()
    runs = 0
    for path in args.logs:
        seen = False
        with open(path, encoding="utf-8", errors="replace") as log:
            for number, line in enumerate(log, 1):
                if not line.startswith("fcov: "):
                    continue
                match = re.fullmatch(r"fcov: (\S+) (\d+)\n?", line)
                if not match:
                    print(f"func_coverage: FAIL, unparsed line {path}:{number}: {line.strip()}")
                    return 1
                seen = True
                counts[match.group(1)] += int(match.group(2))
        if not seen:
            print(f"func_coverage: FAIL, {path} holds no fcov lines")
            return 1
        runs += 1

    # Hold every unhit bin against the plan's list of bins that cannot be hit
    reasons = {}
    for row in read_table(args.plan, EXCLUSION_TABLE):
        if len(row) != 2 or not row[1]:
            print(f"func_coverage: FAIL, exclusion row without a bin and a reason: {row}")
            return 1
        reasons[row[0]] = row[1]
    hit = [name for name in sorted(counts) if counts[name] > 0]
    unhit = [name for name in sorted(counts) if counts[name] == 0]
    for name in sorted(counts):
        note = ""
        if counts[name] == 0:
            note = "  excluded: " + reasons[name][:60] if name in reasons else "  NOT LISTED"
        print(f"{name:<48} {counts[name]:>12}{note}")
    unlisted = [name for name in unhit if name not in reasons]
    stale = [name for name in reasons if counts.get(name, 0) != 0 or name not in counts]
    print(f"\nfunc_coverage: {len(hit)} of {len(counts)} bins hit over {runs} runs, "
          f"{len(unhit) - len(unlisted)} unhit bins excluded by the plan")
    if unlisted:
        print("func_coverage: FAIL, unhit bins not listed in the plan: " + " ".join(unlisted))
    if stale:
        print("func_coverage: FAIL, exclusions of bins that were hit or do not exist: " + " ".join(stale))
    return 1 if unlisted or stale else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError) as error:
        print(f"func_coverage: FAIL, {error}")
        sys.exit(1)
