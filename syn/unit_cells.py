#!/usr/bin/env python3
# =============================================================================
# unit_cells.py : cell count per top-level unit from synth_stat.txt
# =============================================================================
import re
import sys

text = open(sys.argv[1]).read()
parts = re.split(r"^=== (.+?) ===$", text, flags=re.M)
own, children = {}, {}
for name, body in zip(parts[1::2], parts[2::2]):
    cells = re.search(r"^\s+(\d+)\s+\S+\s+cells$", body, re.M)
    subs = re.findall(r"^\s+(\d+)\s+\S+\s+(tnl_\S+)$", body, re.M)
    own[name] = int(cells.group(1)) - sum(int(count) for count, _ in subs) if cells else 0
    children[name] = [child for _, child in subs]


def total(name):
    return own.get(name, 0) + sum(total(child) for child in children.get(name, []))


top = sys.argv[2] if len(sys.argv) > 2 else "tnl_top"
for unit in children.get(top, []):
    print(f"{unit.split('$')[0]:16s} {unit.split('.')[-1]:24s} {total(unit):9d}")
print(f"{top:16s} {'':24s} {total(top):9d}")
