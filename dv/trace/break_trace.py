#!/usr/bin/env python3
# =============================================================================
# break_trace.py : copy of a trace with one wrong atomic result
# =============================================================================

import argparse
import sys

# First record of each kind that gets a wrong result, and the result it gets
BREAKS = {
    "amo": (lambda fields: fields[3].startswith("amo"), lambda value: value ^ 0x100),
    "lr": (lambda fields: fields[3].startswith("lr."), lambda value: value ^ 0x100),
    "sc": (lambda fields: fields[3].startswith("sc.") and int(fields[9], 16) == 0, lambda value: 1),
}


def main():
    parser = argparse.ArgumentParser(description="Write a trace with one atomic result changed")
    parser.add_argument("trace")
    parser.add_argument("output")
    parser.add_argument("kind", choices=sorted(BREAKS))
    args = parser.parse_args()

    match, change = BREAKS[args.kind]
    with open(args.trace, encoding="ascii") as handle:
        lines = handle.read().split("\n")
    for number, line in enumerate(lines):
        fields = line.split()
        if len(fields) == 10 and fields[0] == "A" and match(fields):
            fields[9] = f"{change(int(fields[9], 16)):016x}"
            lines[number] = " ".join(fields)
            break
    else:
        sys.exit(f"break_trace.py: {args.trace} has no {args.kind} record to change")
    with open(args.output, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines))
    print(f"{args.output}: record {fields[1]} ({fields[3]}) now returns {fields[9]}")


if __name__ == "__main__":
    main()
