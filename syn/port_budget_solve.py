#!/usr/bin/env python3
# =============================================================================
# port_budget_solve.py : boundary times from pre-placement port slacks
# =============================================================================
"""Usage: port_budget_solve.py PNR_HOME MARGIN RUN...

Prints the rows of syn/port_budget.txt off the default and the port-to-port
delays, from PNR_HOME/RUN.timing.txt of make pnr-synth and the times in
PNR_HOME/budget/RUN.tcl that the run was timed under.
"""

import math
import re
import sys
from pathlib import Path

import port_budget as pb

PERIOD = pb.PERIOD
# A net fed through glue of the parent comes this much after its sources
GLUE_DELAY = 50


def solve(home, target, runs):
    links = []
    times, errors = pb.budget(links)
    if errors:
        sys.exit("port_budget_solve: the present table fails its check")

    # Nets, from the direct connections
    parent = {key: key for key in times}
    for key in [key for link in links for key in link[:2]]:
        parent.setdefault(key, key)

    def find(key):
        while parent[key] != key:
            parent[key] = parent[parent[key]]
            key = parent[key]
        return key

    for receiver, source, direct in links:
        if direct:
            parent[find(receiver)] = find(source)
    nets = {find(key) for key in parent}
    members = {net: sorted(key for key in parent if find(key) == net) for net in nets}
    fixed = {find(key): pb.EXTERNAL_ARRIVAL for key in parent
             if key[0] == "" and key[1].endswith(("_i", "_ni"))}
    top_outputs = {find(key) for key in parent if key[0] == "" and key[1].endswith("_o")}
    glue = {(find(source), find(receiver)) for receiver, source, direct in links if not direct}

    # Sender's latest output, receiver's latest useful arrival, port-to-port needs
    lower, upper, through = {}, {}, {}
    for run in runs:
        path = pb.run_path(run)
        timing = Path(home, run + ".timing.txt")
        budget = Path(home, "budget", run + ".tcl")
        if budget.stat().st_mtime > timing.stat().st_mtime:
            sys.exit(f"port_budget_solve: {run} was timed before its times changed")
        run_times = {port: int(time) for port, time in
                     re.findall(r"^dict set port_time (\w+) (\d+)", budget.read_text(), re.M)}
        text = timing.read_text()
        for kind, port, slack in re.findall(r"^PORT (IN|OUT) (\w+) (-?[\d.]+)", text, re.M):
            if (path, port) not in times:
                continue
            net = find((path, port))
            if kind == "OUT":
                lower[net] = max(lower.get(net, -PERIOD), run_times[port] - float(slack))
            else:
                upper[net] = min(upper.get(net, 2 * PERIOD), run_times[port] + float(slack))
        for source, target_port, slack in re.findall(r"^THROUGH (\w+) (\w+) (-?[\d.]+)", text, re.M):
            if (path, source) in times and (path, target_port) in times:
                need = run_times[target_port] - run_times[source] - float(slack)
                key = (path, source, target_port)
                ends = (find((path, source)), find((path, target_port)))
                through[key] = max(through.get(key, (-PERIOD,)), (need, *ends))

    def default(net):
        return pb.EXTERNAL_REQUIRED if net in top_outputs else pb.DEFAULT_TIME

    # A net keeps its present time, or else its default, where either fits the
    # target margin, so that only the nets that must move change
    present = {find(key): time for key, time in times.items()}
    involved = {net for edge in [item[1:] for item in through.values()] + list(glue) for net in edge}
    pinned = dict(fixed)
    for net in nets - involved - set(fixed):
        for time in (present.get(net, default(net)), default(net)):
            if net not in pinned and lower.get(net, -PERIOD) + target <= time <= upper.get(net, 2 * PERIOD) \
                    - target:
                pinned[net] = time
    tight = {}

    # Difference constraints x[v] - x[u] <= w, with "zero" as the origin
    def edges(margin, chosen=None):
        chosen = chosen or {}
        result = []
        for net in nets:
            if net in pinned or net in chosen:
                time = pinned.get(net, chosen.get(net))
                result += [("zero", net, time), (net, "zero", -time)]
                continue
            latest = pb.EXTERNAL_REQUIRED if net in top_outputs else PERIOD - 100
            result.append(("zero", net, min(upper.get(net, PERIOD - 200) - margin, latest)))
            result.append((net, "zero", -max(lower.get(net, 200) + margin, 100)))
        for need, source, receiver in through.values():
            if source not in pinned or receiver not in pinned:
                result.append((receiver, source, -(need + path_margin(source, receiver, margin))))
        for source, receiver in glue:
            result.append((receiver, source, -GLUE_DELAY))
        return result

    # A path between two held nets keeps the margin they were held at, less
    # 3 ps for their rounding
    def path_margin(source, receiver, margin):
        if source in tight and receiver in tight:
            return min(tight[source], tight[receiver]) - 3
        return margin

    def shortest(graph, reverse=False):
        distance = dict.fromkeys(nets, float("inf"))
        distance["zero"] = 0
        for _ in range(len(nets) + 2):
            changed = False
            for u, v, w in graph:
                if reverse:
                    u, v = v, u
                if distance[u] + w < distance[v]:
                    distance[v] = distance[u] + w
                    changed = True
            if not changed:
                return distance
        return None

    # Widest common margin, then pin the nets that set it and widen the rest
    while True:
        low, high = -500, 600
        while high - low > 2:
            middle = (low + high) / 2
            low, high = (middle, high) if shortest(edges(middle)) is not None else (low, middle)
        margin = min(low, target)
        graph = edges(margin)
        greatest = shortest(graph)
        if greatest is None:
            sys.exit("port_budget_solve: no times fit, even at a margin of -500 ps")
        least = {net: -value for net, value in shortest(graph, reverse=True).items()}
        if low >= target:
            break
        setting = sorted((net for net in nets if net not in pinned and greatest[net] - least[net] < 20),
                         key=lambda net: members[net])
        if not setting:
            sys.exit(f"port_budget_solve: margin {low:.0f} ps and no net sets it")
        for net in setting:
            pinned[net] = round(least[net])
            tight[net] = low
            names = " ".join(instance + "." + port for instance, port in members[net][:3])
            print(f"# {low:.0f} ps margin: {names}", file=sys.stderr)

    # Times one by one, each kept or moved to the nearest end of the range the
    # others leave. The margin gives up 2 ps, so that every range holds a
    # whole picosecond.
    solved = dict(pinned)
    graph = edges(margin - 2)
    greatest = shortest(graph)
    least = {net: -value for net, value in shortest(graph, reverse=True).items()}
    for net in sorted(nets - set(pinned), key=lambda net: members[net]):
        earliest, latest = math.ceil(least[net]), math.floor(greatest[net])
        time = present.get(net, default(net))
        if time < earliest:
            time = earliest if math.ceil(earliest / 10) * 10 > latest else math.ceil(earliest / 10) * 10
        elif time > latest:
            time = latest if math.floor(latest / 10) * 10 < earliest else math.floor(latest / 10) * 10
        solved[net] = time
        graph = edges(margin - 2, solved)
        greatest = shortest(graph)
        least = {net: -value for net, value in shortest(graph, reverse=True).items()}

    def fits(times):
        for net in nets - set(fixed):
            margin_net = tight.get(net, margin)
            if net in lower and times[net] < lower[net] + margin_net - 2:
                return False
            if net in upper and times[net] > upper[net] - margin_net + 2:
                return False
            if net in top_outputs and times[net] > pb.EXTERNAL_REQUIRED:
                return False
        for need, source, receiver in through.values():
            if times[receiver] - times[source] < need + path_margin(source, receiver, margin) - 2:
                return False
        return all(times[receiver] - times[source] >= GLUE_DELAY for source, receiver in glue)

    # Fewest rows: a moved net goes back to the default wherever every
    # constraint still holds
    if not fits(solved):
        sys.exit("port_budget_solve: rounded times do not fit")
    free = [net for net in nets if net not in fixed]
    for _ in range(4):
        for net in sorted(free, key=lambda net: -abs(solved[net] - pb.DEFAULT_TIME)):
            if net in tight or solved[net] == present.get(net):
                continue
            old = solved[net]
            sources = [solved[source] for source, receiver in glue if receiver == net]
            solved[net] = default(net) if not sources or any(key[1].endswith("_o") for key in members[net]) \
                else max([pb.DEFAULT_TIME] + sources)
            if not fits(solved):
                solved[net] = old

    rows = []
    for net in free:
        keys = [key for key in members[net] if key[0]]
        sources = [solved[source] for source, receiver in glue if receiver == net]
        if any(key[1].endswith("_o") for key in keys):
            outputs = [key for key in keys if key[1].endswith("_o")]
            depth = min(key[0].count("/") for key in outputs)
            keys = [key for key in outputs if key[0].count("/") == depth]
            implied = default(net)
        else:
            keys = keys[:1]
            implied = max([pb.DEFAULT_TIME] + sources)
        if solved[net] != implied:
            rows += [(key, solved[net]) for key in keys]
    print(f"# {margin:.0f} ps margin on every other net and path, {len(rows)} rows off the default")
    for (instance, port), time in sorted(rows):
        print(f"{instance:<16}{port:<22}{time:>4}")
    print()
    for (path, source, target_port), (need, *_) in sorted(through.items()):
        print(f"through  {path:<16}{source:<19}{target_port:<22}{need - pb.SETUP_UNCERTAINTY:>4.0f}")


def main():
    if len(sys.argv) < 4 or not sys.argv[2].isdigit():
        sys.exit(__doc__)
    solve(sys.argv[1], int(sys.argv[2]), sys.argv[3:])


if __name__ == "__main__":
    main()
