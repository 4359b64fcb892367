#!/usr/bin/env python3
# =============================================================================
# trace_summary.py : totals of the trace replay runs
# =============================================================================

import argparse
import os
import re
import sys

MEASURE = re.compile(
    r"^MEASURE trace replay (?P<program>\S+) \((?P<label>[^)]*)\): (?P<records>\d+) records, "
    r"(?P<loads>\d+) loads compared, (?P<atomics>\d+) atomics compared, (?P<fences>\d+) fences, "
    r"(?P<retries>\d+) SC retries, (?P<mismatches>\d+) mismatches, (?P<lines>\d+) of \d+ final lines differ"
    r"(?P<unfinished> \(replay not finished\))?")
FIELDS = ("records", "loads", "atomics", "fences", "retries", "mismatches", "lines")


def main():
    parser = argparse.ArgumentParser(description="Add up the trace replay lines of the run logs")
    parser.add_argument("results", help="folder holding <run>.log")
    parser.add_argument("runs", nargs="+", help="trace run names")
    args = parser.parse_args()

    totals = dict.fromkeys(FIELDS, 0)
    programs = set()
    unfinished = []
    missing = []
    for run in args.runs:
        path = os.path.join(args.results, f"{run}.log")
        match = None
        if os.path.exists(path):
            with open(path, encoding="utf-8", errors="replace") as handle:
                for line in handle:
                    match = MEASURE.match(line) or match
        if match is None:
            missing.append(run)
            continue
        programs.add(match["program"])
        for field in FIELDS:
            totals[field] += int(match[field])
        if match["unfinished"]:
            unfinished.append(run)

    print(f"TRACE replay: {len(args.runs)} runs of {len(programs)} programs, {totals['records']} records, "
          f"{totals['loads']} loads compared, {totals['atomics']} atomics compared, {totals['fences']} fences, "
          f"{totals['retries']} SC retries, {totals['mismatches']} mismatches, "
          f"{totals['lines']} final lines differ")
    if unfinished:
        print(f"TRACE replay not finished: {' '.join(unfinished)}")
    if missing:
        print(f"TRACE replay without a summary line: {' '.join(missing)}")


if __name__ == "__main__":
    sys.exit(main())
