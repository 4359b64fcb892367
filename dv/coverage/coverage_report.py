#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : merge coverage data and report per unit
# =============================================================================
import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
HERE = os.path.dirname(os.path.abspath(__file__))

# File name prefix to unit, first match wins
UNITS = [
    ("tnl_alloc", "alloc"),
    ("tnl_lq", "lq"),
    ("tnl_pipe", "pipe"),
    ("tnl_dtlb", "dtlb"),
    ("tnl_pmp", "dtlb"),
    ("tnl_sq", "sq"),
    ("tnl_sb", "sb"),
    ("tnl_amo", "amo"),
    ("tnl_io", "io"),
    ("tnl_mdp", "mdp"),
    ("tnl_dcache", "dcache"),
    ("tnl_plru", "dcache"),
    ("tnl_ram", "dcache"),
    ("tnl_mshr", "mshr"),
    ("tnl_wbb", "mshr"),
    ("tnl_rr_arb", "mshr"),
    ("tnl_top", "top"),
    ("tnl_pkg", "pkg"),
]

# Toggle points are the rise and fall covers of dv/tb/tnl_tb_cover_toggle.sv,
# one instance per signal under the state cover module, named <unit>_<signal>
TOGGLE_SCOPE = "u_cover_state"
TOGGLE_POINT = re.compile(r"^(?P<signal>[a-z_]+)\.g_bit\[(?P<bit>\d+)\]\.(?P<edge>rise|fall)$")
TOGGLE_UNITS = ["alloc", "pipe", "dtlb", "lq", "sq", "sb", "amo", "io", "mdp", "dcache", "mshr"]


def unit_of(path):
    name = os.path.basename(path)
    for prefix, unit in UNITS:
        if name.startswith(prefix):
            return unit
    return None


def demangle(hierarchy):
    """Verilator's escaped generate scopes back to brackets and dots."""
    return hierarchy.replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")


def read_runs_state(build, runs, known):
    """Result and data file of every run; returns data files and failures."""
    data_files = []
    failures = []
    for run in runs:
        result_path = os.path.join(build, run + ".result")
        data_path = os.path.join(build, run + ".dat")
        result = open(result_path).read().strip() if os.path.exists(result_path) else "MISSING"
        has_data = os.path.exists(data_path)
        if has_data:
            data_files.append(data_path)
        if run in known:
            if result != "PASS":
                print(f"known failure ({result}): {run}" + ("" if has_data else ", no data file"))
                continue
        if result != "PASS":
            failures.append(f"run {run}: {result}, see {os.path.join(build, run + '.log')}")
        if not has_data:
            failures.append(f"run {run}: data file {data_path} missing")
    return data_files, failures


def parse_data(path, failures):
    """Points of a verilator_coverage data file as (fields, count).

    Every line must be the header comment or a point with its file, line and
    type, so a format change fails the report instead of dropping points."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = pattern.match(text)
            fields = {}
            if match:
                for item in match.group(1).split("\001"):
                    if "\002" in item:
                        key, value = item.split("\002", 1)
                        fields[key] = value
            if not match or not all(key in fields for key in ("f", "l", "t", "h")):
                failures.append(f"{path}:{number}: line not understood: {text[:80]!r}")
                continue
            points.append((fields, int(match.group(2))))
    return points


def line_set(text):
    """Lines named by an S field such as 12,14-16."""
    lines = set()
    for part in text.split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_list(path, columns):
    """Tab-separated rows of a list file, comments and blank lines skipped."""
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            cells = [cell.strip() for cell in re.split(r"\t+", text.rstrip("\n"))]
            if len(cells) < columns or not all(cells[:columns]):
                sys.exit(f"coverage: {path}:{number}: expected {columns} tab-separated columns")
            rows.append((number, cells))
    return rows


def read_exclusions(path, failures):
    """Excluded points by (file, line), with the point kinds and the row number.

    The anchor is the whole text of a source line without its indentation. A
    suffix [N] takes only the Nth line with that text. Points is "all" or a
    comma-separated list of point kinds such as else or elsif."""
    excluded = {}
    for number, cells in read_list(path, 4):
        source, anchor, kinds, reason = cells[:4]
        occurrence = 0
        match = re.match(r"^(.*)\[(\d+)\]$", anchor)
        if match:
            anchor, occurrence = match.group(1).strip(), int(match.group(2))
        try:
            text = open(source).read().splitlines()
        except OSError:
            failures.append(f"exclusion {path}:{number}: {source} cannot be read")
            continue
        lines = [index + 1 for index, line in enumerate(text) if line.strip() == anchor]
        if occurrence:
            lines = lines[occurrence - 1:occurrence]
        if not lines:
            failures.append(f"exclusion {path}:{number}: no line of {source} reads '{anchor}'")
        for line in lines:
            excluded[(source, line)] = (number, None if kinds == "all" else set(kinds.split(",")), reason)
    return excluded


def ranges(lines):
    """Consecutive runs of line numbers, as (first, last)."""
    result = []
    for line in sorted(lines):
        if result and line <= result[-1][1] + 1:
            result[-1][1] = line
        else:
            result.append([line, line])
    return result


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


def figure(pair):
    return f"{pair[0]:>6}/{pair[1]:<6} {percent(pair):>6.1f}%"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, help="folder of the runs' results and data files")
    parser.add_argument("--out", required=True, help="folder for the merged data and the lists")
    parser.add_argument("--known", required=True)
    parser.add_argument("--exclusions", default=os.path.join(HERE, "exclusions"))
    parser.add_argument("--cover-points", default=os.path.join(HERE, "cover_points"))
    parser.add_argument("--known-misses", default=os.path.join(HERE, "known_misses"))
    parser.add_argument("--top", type=int, default=6, help="uncovered ranges printed per unit")
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()

    known = set()
    if os.path.exists(args.known):
        known = {line.strip() for line in open(args.known) if line.strip() and not line.startswith("#")}

    # Targets known to be missed: a unit below a figure or a cover point not hit
    known_misses = {}
    for number, cells in read_list(args.known_misses, 3):
        if cells[0] not in ("unit", "cover"):
            sys.exit(f"coverage: {args.known_misses}:{number}: kind must be unit or cover")
        known_misses[(cells[0], cells[1])] = cells[2]
    met_misses = set(known_misses)

    # Runs and data files
    data_files, failures = read_runs_state(args.build, args.runs, known)
    if not data_files:
        print("coverage: FAILED, no data file")
        return 1

    # Merge and annotate with verilator_coverage
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    annotated = os.path.join(args.out, "annotated")
    with open(os.path.join(args.out, "data_files.txt"), "w") as handle:
        handle.write("\n".join(data_files) + "\n")
    try:
        subprocess.run(["verilator_coverage", "--write", merged] + data_files, check=True,
                       stdout=subprocess.DEVNULL)
        subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged],
                       check=True, stdout=subprocess.DEVNULL)
    except (OSError, subprocess.CalledProcessError) as error:
        print(f"coverage: FAILED, verilator_coverage: {error}")
        return 1

    points = parse_data(merged, failures)
    if not points:
        print(f"coverage: FAILED, {merged} holds no points")
        return 1

    excluded = read_exclusions(args.exclusions, failures)
    excluded_hits = defaultdict(int)

    # Union over instances and builds, excluded points set apart
    line_blocks = defaultdict(int)
    block_lines = {}
    branches = defaultdict(int)
    user = defaultdict(int)
    for fields, count in points:
        source = fields["f"]
        kind = fields["t"]
        if kind == "user":
            user[(demangle(fields["h"]), source)] += count
            continue
        if not source.startswith("rtl/"):
            continue
        if kind not in ("line", "branch"):
            failures.append(f"point of unknown type '{kind}' at {source}:{fields['l']}")
            continue
        key = (source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        rule = excluded.get(key[:2])
        if rule and (rule[1] is None or key[3] in rule[1]):
            excluded_hits[key[:2]] += count
            continue
        if kind == "line":
            line_blocks[key] = max(line_blocks[key], count)
            block_lines[key] = line_set(fields.get("S", "")) or {key[1]}
        else:
            branches[key] = max(branches[key], count)

    for where, (number, kinds, reason) in sorted(excluded.items()):
        if where not in excluded_hits:
            failures.append(f"exclusion row at line {number}: {where[0]}:{where[1]} has no such coverage point")
        elif excluded_hits[where]:
            failures.append(f"excluded point at {where[0]}:{where[1]} was reached "
                            f"{excluded_hits[where]} times (exclusion row at line {number})")

    # Source lines: a line is covered when every block on it was entered
    line_hit = {}
    for key, count in line_blocks.items():
        for line in block_lines[key]:
            where = (key[0], line)
            line_hit[where] = line_hit.get(where, True) and count > 0

    unit_lines = defaultdict(lambda: [0, 0])
    unit_branches = defaultdict(lambda: [0, 0])
    missed_lines = defaultdict(set)
    unmapped = set()
    for (source, line), hit in line_hit.items():
        unit = unit_of(source)
        if unit is None:
            unmapped.add(source)
            continue
        unit_lines[unit][1] += 1
        if hit:
            unit_lines[unit][0] += 1
        else:
            missed_lines[unit].add((source, line))
    for (source, line, column, kind), count in branches.items():
        unit = unit_of(source)
        if unit is None:
            unmapped.add(source)
            continue
        unit_branches[unit][1] += 1
        if count:
            unit_branches[unit][0] += 1
        else:
            missed_lines[unit].add((source, line))
    for source in sorted(unmapped):
        failures.append(f"{source} belongs to no unit of coverage_report.py")

    # Per-unit table, each unit held to the targets
    print(f"{'unit':<8} {'lines':>13} {'%':>7} {'branches':>13} {'%':>7}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    for unit in sorted(set(unit_lines) | set(unit_branches)):
        lines = unit_lines[unit]
        arms = unit_branches[unit]
        total_lines = [total_lines[0] + lines[0], total_lines[1] + lines[1]]
        total_branches = [total_branches[0] + arms[0], total_branches[1] + arms[1]]
        print(f"{unit:<8} {figure(lines)} {figure(arms)}")
        below = []
        if percent(lines) < LINE_TARGET:
            below.append(f"line coverage {percent(lines):.1f}% below {LINE_TARGET:.0f}%")
        if percent(arms) < BRANCH_TARGET:
            below.append(f"branch coverage {percent(arms):.1f}% below {BRANCH_TARGET:.0f}%")
        if below and ("unit", unit) in known_misses:
            met_misses.discard(("unit", unit))
            print(f"known miss: unit {unit}: {', '.join(below)} ({known_misses[('unit', unit)]})")
        else:
            failures.extend(f"unit {unit}: {text}" for text in below)
    print(f"{'total':<8} {figure(total_lines)} {figure(total_branches)}")
    if percent(total_lines) < LINE_TARGET:
        failures.append(f"line coverage {percent(total_lines):.1f}% below {LINE_TARGET:.0f}%")
    if percent(total_branches) < BRANCH_TARGET:
        failures.append(f"branch coverage {percent(total_branches):.1f}% below {BRANCH_TARGET:.0f}%")
    print(f"coverage: {len(excluded)} excluded lines, annotated sources in {annotated}")

    # Largest uncovered ranges per unit, all of them in a file
    uncovered_path = os.path.join(args.out, "uncovered.txt")
    with open(uncovered_path, "w") as handle:
        for unit in sorted(missed_lines):
            by_file = defaultdict(set)
            for source, line in missed_lines[unit]:
                by_file[source].add(line)
            spans = []
            for source, lines in by_file.items():
                for first, last in ranges(lines):
                    spans.append((last - first + 1, source, first, last))
            spans.sort(key=lambda span: (-span[0], span[1], span[2]))
            for size, source, first, last in spans:
                handle.write(f"{unit}\t{source}:{first}-{last}\t{size}\n")
            shown = ", ".join(f"{source}:{first}-{last}" if first != last else f"{source}:{first}"
                              for size, source, first, last in spans[:args.top])
            print(f"uncovered {unit}: {shown}")
    print(f"coverage: every uncovered range in {uncovered_path}")

    # Toggles of the control state, rise and fall of each bit over every build
    edges = defaultdict(int)
    for (hierarchy, source), count in user.items():
        parts = hierarchy.split("." + TOGGLE_SCOPE + ".", 1)
        if len(parts) != 2 or ".g_bit[" not in parts[1]:
            continue
        match = TOGGLE_POINT.match(parts[1])
        if not match:
            failures.append(f"toggle point not understood: {hierarchy}")
            continue
        edges[(match["signal"], int(match["bit"]), match["edge"])] += count
    if not edges:
        failures.append(f"no toggle points under {TOGGLE_SCOPE} in the data")
    unit_toggles = defaultdict(lambda: [0, 0])
    untoggled = defaultdict(list)
    for (signal, bit, edge), count in sorted(edges.items()):
        unit = signal.split("_", 1)[0]
        if unit not in TOGGLE_UNITS:
            failures.append(f"toggle signal {signal} belongs to no unit")
            continue
        unit_toggles[unit][1] += 1
        if count:
            unit_toggles[unit][0] += 1
        else:
            untoggled[signal].append(f"{bit}{'+' if edge == 'rise' else '-'}")
    total_toggles = [sum(pair[0] for pair in unit_toggles.values()), sum(pair[1] for pair in unit_toggles.values())]
    print(f"{'unit':<8} {'toggles':>13} {'%':>7}")
    for unit in TOGGLE_UNITS:
        if unit in unit_toggles:
            print(f"{unit:<8} {figure(unit_toggles[unit])}")
    print(f"{'total':<8} {figure(total_toggles)}")
    untoggled_path = os.path.join(args.out, "untoggled.txt")
    with open(untoggled_path, "w") as handle:
        for signal, missed in sorted(untoggled.items()):
            handle.write(f"{signal}\t{' '.join(missed)}\n")
            print(f"untoggled {signal}: {len(missed)} edges, {' '.join(missed[:12])}"
                  + (" ..." if len(missed) > 12 else ""))
    print(f"coverage: every untoggled edge (bit and + for rise or - for fall) in {untoggled_path}")

    # Cover points: the scope is a module or instance name on the path
    hit_count = 0
    missed_names = []
    rows = read_list(args.cover_points, 4)
    for number, (name, section, scope, label) in [(n, c[:4]) for n, c in rows]:
        if scope == "-":
            print(f"cover {name:<24} section {section:<4} outside simulation ({label})")
            continue
        matches = [count for (hierarchy, source), count in user.items()
                   if hierarchy.endswith("." + label) and scope in hierarchy.split(".")[:-1]]
        if not matches:
            failures.append(f"cover point {name}: no '{label}' under {scope} in the data")
            print(f"cover {name:<24} section {section:<4} NOT BUILT")
        elif sum(matches) == 0:
            missed_names.append(name)
            print(f"cover {name:<24} section {section:<4} missed")
        else:
            hit_count += 1
            print(f"cover {name:<24} section {section:<4} hit {sum(matches)}")
    for name in missed_names:
        if ("cover", name) in known_misses:
            met_misses.discard(("cover", name))
            print(f"known miss: cover point {name} ({known_misses[('cover', name)]})")
        else:
            failures.append(f"cover point {name} missed")

    # A known miss that is now met must leave the list
    for kind, name in sorted(met_misses):
        failures.append(f"{kind} {name} is listed in {args.known_misses} but is no longer missed")

    # Cover points of the design itself, for information
    design = defaultdict(int)
    for (hierarchy, source), count in user.items():
        if source.startswith("rtl/"):
            design[(source, hierarchy.rsplit(".", 1)[-1])] += count
    design_missed = sorted(f"{source}:{label}" for (source, label), count in design.items() if count == 0)
    print(f"design cover points: {len(design) - len(design_missed)} of {len(design)} hit"
          + (f", missed {', '.join(design_missed)}" if design_missed else ""))

    # Outcome
    for failure in failures:
        print(f"FAILED: {failure}")
    print(f"coverage: lines {percent(total_lines):.1f}%, branches {percent(total_branches):.1f}%, "
          f"toggles {percent(total_toggles):.1f}%, {hit_count} cover points hit, "
          f"{len(missed_names)} missed, {len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
