#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw one-line RTL faults into mutants.tsv
# =============================================================================
"""Draws lines with shuf across the unit files of rtl/tnl.f, half of them from
control logic, picks a fault for each from a fixed operator list and appends
the rows to dv/mutants/mutants.tsv. Rows already in the table are kept."""

import argparse
import os
import re
import subprocess
import sys

HEADER = [
    "# Deliberate test bugs, applied only to copies of rtl/ by dv/mutants/run_mutant.sh.",
    "# Each row is a one-line fault and the dv/tests.mk run expected to catch it. A row",
    "# leaves the table only when it no longer builds or its line is gone, and later draws",
    "# only add rows. A seventh column 'waived: <reason>' marks a surviving equivalent.",
]
COLUMNS = ["id", "file", "line", "old", "new", "test", "waiver"]

# Unit run expected to catch a fault, by file name prefix
RUN_OF_PREFIX = [
    ("tnl_alloc", "alloc_16_12"),
    ("tnl_lq", "lq_16_12_1"),
    ("tnl_pipe", "pipe_seed1"),
    ("tnl_dtlb", "dtlb_16_1"),
    ("tnl_pmp", "dtlb_16_1"),
    ("tnl_sq", "sq_12_2"),
    ("tnl_sb", "sb_4_3"),
    ("tnl_dcache", "dcache_8_64_2"),
    ("tnl_plru", "dcache_8_64_2"),
    ("tnl_mshr", "mshr_16_4_2_64"),
    ("tnl_wbb", "mshr_16_4_2_64"),
    ("tnl_rr_arb", "mshr_16_4_2_64"),
    ("tnl_amo", "amo_32_seed1"),
    ("tnl_io", "io_seed1"),
    ("tnl_mdp", "mdp_16_12"),
]

SKIPPED_FILES = ("_pkg.sv", "tnl_top.sv", "tnl_ram_1rw.sv", "tnl_ram_1r1w.sv")
COMPARE = r"(==|!=|<=|>=|<|>)"


def balanced_condition(text):
    """Span of the condition of the first 'if (' when it closes on this line."""
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return match.end(), index
    return None


def invert_condition(text):
    span = balanced_condition(text)
    if not span:
        return None
    start, end = span
    return text[:start] + "!(" + text[start:end] + ")" + text[end:]


def swap_and_or(text):
    if "&&" in text:
        return text.replace("&&", "||", 1)
    if "||" in text:
        return text.replace("||", "&&", 1)
    return None


def off_by_one(text):
    code = text.split("//")[0]
    match = re.search(COMPARE + r"\s*(\d+)\b(?!')", code)
    if not match or (match.group(1) == "<=" and re.match(r"\s*\w[\w.\[\]]*\s*<=", code)):
        return None
    value = int(match.group(2)) + 1
    return text[:match.start(2)] + str(value) + text[match.end(2):]


def stuck_valid(text):
    match = re.match(r"(\s*[\w.\[\]]*valid[\w.\[\]]*\s*(<=|=)\s*)([^;]+);", text)
    if not match or match.group(3).strip() in ("1'b0", "'0", "0"):
        return None
    return match.group(1) + "1'b0;" + text[match.end():]


def swap_less(text):
    span = balanced_condition(text)
    if not span:
        return None
    start, end = span
    condition = text[start:end]
    if "<=" in condition:
        condition = condition.replace("<=", "<", 1)
    elif re.search(r"[^<]<[^<=]", condition):
        condition = re.sub(r"([^<])<([^<=])", r"\1<=\2", condition, count=1)
    else:
        return None
    return text[:start] + condition + text[end:]


def drop_enable(text):
    span = balanced_condition(text)
    if not span or re.search(r"\brst_ni\b", text):
        return None
    start, end = span
    return text[:start] + "1'b1" + text[end:]


OPERATORS = [
    ("invert a condition", invert_condition),
    ("swap && and ||", swap_and_or),
    ("off-by-one on a compare", off_by_one),
    ("stuck-at on a valid bit", stuck_valid),
    ("swap < and <=", swap_less),
    ("drop an enable", drop_enable),
]


def is_control(text):
    code = text.split("//")[0]
    if re.search(r"\b(if|case|assign)\b", code):
        return True
    return bool(re.search(r"\b\w*(_q|_d|valid\w*)\s*(<=|=)", code))


def candidates(files):
    control, other = [], []
    for path in files:
        in_comment = False
        macro_depth = 0
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                stripped = text.strip()
                if in_comment:
                    in_comment = "*/" not in stripped
                    continue
                # Assertion macros and properties are checks, not design logic
                if macro_depth > 0 or stripped.startswith("`TNL_"):
                    macro_depth += text.count("(") - text.count(")")
                    macro_depth = max(macro_depth, 0)
                    continue
                if "|->" in text or "|=>" in text or re.search(r"\b(assert|assume|cover)\b", text):
                    continue
                if re.search(r"\brst_ni\b", text):
                    continue
                if stripped.startswith("/*"):
                    in_comment = "*/" not in stripped
                    continue
                if not stripped or stripped.startswith("//") or stripped.startswith("`"):
                    continue
                if re.match(r"(module|endmodule|import|input|output|parameter|localparam|typedef)\b", stripped):
                    continue
                if "\t" in text or not any(operator(text) for _, operator in OPERATORS):
                    continue
                key = f"{path}:{number}"
                (control if is_control(text) else other).append(key)
    return control, other


def shuf(keys, count):
    if not keys:
        return []
    result = subprocess.run(["shuf", "-n", str(count)], input="\n".join(keys) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def run_for(path):
    name = os.path.basename(path)
    for prefix, run in RUN_OF_PREFIX:
        if name.startswith(prefix):
            return run
    sys.exit(f"no unit run for {path}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--filelist", default="rtl/tnl.f")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()

    with open(args.filelist) as handle:
        files = [line.strip() for line in handle
                 if line.strip() and not line.startswith("#") and not line.strip().endswith(SKIPPED_FILES)]

    rows = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            rows = [line.rstrip("\n").split("\t") for line in handle
                    if line.strip() and not line.startswith("#") and not line.startswith("id\t")]
    taken = {f"{row[1]}:{row[2]}" for row in rows}
    next_id = max([int(row[0]) for row in rows], default=0) + 1

    control, other = candidates(files)
    control = [key for key in control if key not in taken]
    other = [key for key in other if key not in taken]

    # Keep the whole table half control, replacements included
    control_rows = sum(1 for row in rows if is_control(row[3]))
    control_wanted = min(max((len(rows) + args.count) // 2 - control_rows, 0), args.count)
    drawn = shuf(control, control_wanted) + shuf(other, args.count - control_wanted)
    if len(drawn) < args.count:
        sys.exit(f"only {len(drawn)} mutable lines found, {args.count} wanted")

    for index, key in enumerate(drawn):
        path, number = key.rsplit(":", 1)
        with open(path) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        applicable = [(name, operator(text)) for name, operator in OPERATORS if operator(text)]
        name, new = applicable[(next_id + index) % len(applicable)]
        rows.append([str(next_id + index), path, number, text, new, run_for(path)])

    with open(args.table, "w") as handle:
        handle.write("\n".join(HEADER) + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(drawn)} rows added to {args.table}, {len(rows)} in all")


if __name__ == "__main__":
    main()
