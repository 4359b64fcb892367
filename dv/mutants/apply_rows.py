#!/usr/bin/env python3
# =============================================================================
# apply_rows.py : put rows of mutants.tsv into a copy of rtl/
# =============================================================================
# Usage: apply_rows.py single|together TABLE COPY ID...
# Prints one line per row: ID, then applied, line-gone or guard-error, then the
# line it took. Single replaces the line by the row's new text. Together keeps
# the old text as well and chooses between them at run time by +mutant=ID, so
# that one build serves every row of a run. The text that a row changes must
# then widen to a whole operand, with (, =, <=, return or a comma on its left
# and ), ; or a comma on its right.
import re
import sys

TOKEN = re.compile(r"\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|'[01xXzZ]|[A-Za-z_$][\w$]*|\d+"
                   r"|<=|>=|==|!=|&&|\|\||<<|>>|::|\S")
LEFT = {"(", ",", "=", "<=", "return"}
RIGHT = {")", ",", ";"}
PARAMETER = re.compile(r"\s*(localparam|parameter)\b")


def tokens(text):
    return [(match.group(), match.start(), match.end()) for match in TOKEN.finditer(text)]


def balanced(items):
    depth = 0
    for text, _, _ in items:
        depth += {"(": 1, ")": -1}.get(text, 0)
        if depth < 0:
            return False
    return depth == 0


def guard(old, new, number):
    """Old line with the smallest whole operand that differs chosen at run time."""
    a, b = tokens(old), tokens(new)
    head = 0
    while head < min(len(a), len(b)) and a[head][0] == b[head][0]:
        head += 1
    tail = 0
    while tail < min(len(a), len(b)) - head and a[-1 - tail][0] == b[-1 - tail][0]:
        tail += 1
    best = None
    for left in range(head, 0, -1):
        for right in range(tail, 0, -1):
            if a[left - 1][0] not in LEFT or a[len(a) - right][0] not in RIGHT:
                continue
            span_a = a[left:len(a) - right]
            span_b = b[left:len(b) - right]
            if span_a and span_b and balanced(span_a) and balanced(span_b):
                if best is None or len(span_a) + len(span_b) < best[0]:
                    best = (len(span_a) + len(span_b), span_a, span_b)
    if best is None:
        return None
    span_a, span_b = best[1:]
    start, end = span_a[0][1], span_a[-1][2]
    faulty = new[span_b[0][1]:span_b[-1][2]]
    return f"{old[:start]}(tnl_pkg::mutant_q[{number}] ? ({faulty}) : ({old[start:end]})){old[end:]}"


CHOICE = """
  function automatic logic [255:0] mutant_choice();
    int unsigned  number;
    logic [255:0] chosen;
    chosen = '0;
    if ($value$plusargs("mutant=%d", number)) chosen[number[7:0]] = 1'b1;
    return chosen;
  endfunction

  logic [255:0] mutant_q = mutant_choice();

endpackage"""


def main():
    mode, table, directory = sys.argv[1:4]
    wanted = sys.argv[4:]
    rows = {}
    for text in open(table):
        fields = text.rstrip("\n").split("\t")
        if not text.startswith("#") and fields[0] in wanted:
            rows[fields[0]] = fields

    files = {}
    for number in wanted:
        path, line, old, new = rows[number][1:5]
        target = f"{directory}/{path}"
        lines = files.setdefault(target, open(target).read().split("\n"))
        index = int(line) - 1
        if not (0 <= index < len(lines) and lines[index] == old):
            found = [i for i, text in enumerate(lines) if text == old]
            index = found[0] if len(found) == 1 else -1
        if index < 0:
            print(number, "line-gone", line)
            continue
        # A parameter must stay constant, so its row is built alone
        if mode == "together" and PARAMETER.match(old):
            text = None
        else:
            text = guard(old, new, number) if mode == "together" else new
        if text is None:
            print(number, "guard-error", index + 1)
            continue
        lines[index] = text
        print(number, "applied", index + 1)

    for target, lines in files.items():
        open(target, "w").write("\n".join(lines))

    # Run-time choice in the copy's package
    if mode == "together":
        package = f"{directory}/rtl/tnl_pkg.sv"
        head, _, tail = open(package).read().rpartition("endpackage")
        open(package, "w").write(head + CHOICE.lstrip("\n") + tail)


if __name__ == "__main__":
    main()
