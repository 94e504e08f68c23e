#!/usr/bin/env python3
"""Merge the functional coverage bins that the harness prints ("fcov: BIN COUNT") over many logs."""

import argparse
import collections
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("logs", nargs="+", help="harness logs")
    args = parser.parse_args()

    # Sum every bin over the logs, and remember which run hit it first
    counts = collections.Counter()
    first = {}
    runs = 0
    for path in args.logs:
        seen = False
        with open(path, encoding="utf-8", errors="replace") as log:
            for line in log:
                if not line.startswith("fcov: "):
                    continue
                seen = True
                _, name, count = line.split()
                counts[name] += int(count)
                if int(count) > 0 and name not in first:
                    first[name] = path
        runs += seen
    if runs == 0:
        print("func_coverage: FAIL, no log holds fcov lines")
        return 1

    hit = [name for name in sorted(counts) if counts[name] > 0]
    unhit = [name for name in sorted(counts) if counts[name] == 0]
    for name in sorted(counts):
        print(f"{name:<48} {counts[name]:>12}")
    print(f"\nfunc_coverage: {len(hit)} of {len(counts)} bins hit over {runs} runs")
    if unhit:
        print("func_coverage: unhit bins: " + " ".join(unhit))
    return 0


if __name__ == "__main__":
    sys.exit(main())
