#!/usr/bin/env python3
# =============================================================================
# unit_cells.py : cells and flip-flops per unit from synth_stat.txt
# =============================================================================
import re
import sys

text = open(sys.argv[1]).read()
parts = re.split(r"^=== (.+?) ===$", text, flags=re.M)
own, own_flops, children = {}, {}, {}
for name, body in zip(parts[1::2], parts[2::2]):
    cells = re.search(r"^\s+(\d+)\s+\S+\s+cells$", body, re.M)
    subs = re.findall(r"^\s+(\d+)\s+\S+\s+(tnl_\S+)$", body, re.M)
    flops = re.findall(r"^\s+(\d+)\s+\S+\s+DFF\S+$", body, re.M)
    own[name] = int(cells.group(1)) - sum(int(count) for count, _ in subs) if cells else 0
    own_flops[name] = sum(int(count) for count in flops)
    children[name] = [child for _, child in subs]


def total(table, name):
    return table.get(name, 0) + sum(total(table, child) for child in children.get(name, []))


# Each unit below the top, then the top's own logic and its total
top = sys.argv[2] if len(sys.argv) > 2 else "tnl_top"
print(f"{'module':16s} {'instance':24s} {'cells':>9s} {'flops':>7s}")
for unit in children.get(top, []):
    print(f"{unit.split('$')[0]:16s} {unit.split('.')[-1]:24s} {total(own, unit):9d} {total(own_flops, unit):7d}")
print(f"{top:16s} {'(own logic)':24s} {own.get(top, 0):9d} {own_flops.get(top, 0):7d}")
print(f"{top:16s} {'':24s} {total(own, top):9d} {total(own_flops, top):7d}")
