#!/usr/bin/env python3
# =============================================================================
# litmus_table.py : outcome table of the litmus runs
# =============================================================================
"""Usage: litmus_table.py RESULTS_DIR [--known FILE] RUN...

Reads RESULTS_DIR/RUN.log for every run and prints one table of the litmus
outcomes. Exits with 1 if a run left no table or showed a forbidden or
unclassified outcome, unless the run is listed in the known-failures FILE.
"""

import sys
from pathlib import Path


def read_table(log):
    table = {"iterations": None, "outcomes": [], "patterns": []}
    for line in log.read_text(errors="replace").splitlines():
        if not line.startswith("LITMUS |"):
            continue
        fields = [field.strip() for field in line.split("|")[1:]]
        if len(fields) < 4:
            continue
        kind = fields[1]
        if kind == "iterations":
            table["test"] = fields[0]
            table["iterations"] = int(fields[2])
        elif kind == "outcome" and len(fields) == 5:
            table["outcomes"].append((fields[2], int(fields[3]), fields[4]))
        elif kind in ("forbidden", "relaxed") and len(fields) == 4:
            table["patterns"].append((kind, fields[2], int(fields[3])))
    return table


def main(argv):
    if len(argv) < 2:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    results = Path(argv[0])
    runs = argv[1:]
    known = set()
    if len(runs) >= 2 and runs[0] == "--known":
        for line in Path(runs[1]).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                known.add(line.strip())
        runs = runs[2:]

    problems = []
    rows = []
    relaxed_total = 0
    relaxed_seen = 0
    not_seen = []
    for run in runs:
        log = results / f"{run}.log"
        if not log.is_file():
            problems.append((run, f"{run}: no log"))
            continue
        table = read_table(log)
        if table["iterations"] is None:
            problems.append((run, f"{run}: no outcome table in {log}"))
            continue
        first = True
        for outcome, count, kind in sorted(table["outcomes"]):
            rows.append((run if first else "", str(table["iterations"]) if first else "", outcome, str(count), kind))
            first = False
            if kind in ("forbidden", "unclassified"):
                problems.append((run, f"{run}: {kind} outcome {outcome} seen {count} times"))
        for kind, pattern, seen in table["patterns"]:
            if kind != "relaxed":
                continue
            relaxed_total += 1
            if seen:
                relaxed_seen += 1
            else:
                not_seen.append(f"{run} ({pattern})")

    # Table
    header = ("run", "iterations", "outcome", "count", "class")
    widths = [max(len(row[i]) for row in rows + [header]) for i in range(len(header))]
    print("litmus outcomes")
    for row in [header] + rows:
        print(f"  {row[0]:<{widths[0]}}  {row[1]:>{widths[1]}}  {row[2]:<{widths[2]}}  "
              f"{row[3]:>{widths[3]}}  {row[4]}")
    print(f"litmus: {len(runs)} runs, relaxed outcomes seen in {relaxed_seen} of {relaxed_total}")
    for entry in not_seen:
        print(f"litmus: relaxed outcome not seen: {entry}")
    failing = 0
    for run, entry in problems:
        if run in known:
            print(f"litmus known failure: {entry}")
        else:
            print(f"litmus FAILED: {entry}")
            failing += 1
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
