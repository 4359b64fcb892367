#!/usr/bin/env python3
# =============================================================================
# port_budget.py : boundary times of unit ports, checked and written
# =============================================================================
"""Boundary time of every net between layout runs.

port_budget.py check            checks the table against the RTL connections
port_budget.py tcl RUN FILE     writes the port times of one layout run
"""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "syn" / "port_budget.txt"

PERIOD = 2500
SETUP_UNCERTAINTY = 50
DEFAULT_TIME = PERIOD // 2

# Ports of tnl_top arrive 30 % into the cycle and are needed 30 % before its end
EXTERNAL_ARRIVAL = 750
EXTERNAL_REQUIRED = PERIOD - 750

# A register of the parent module drives its net after its clock-to-output
REGISTER_TIME = 100

# Modules whose instances are followed into their sub-modules
HIERARCHY = {"tnl_top": "rtl/tnl_top.sv", "tnl_lq": "rtl/tnl_lq.sv", "tnl_mshr": "rtl/tnl_mshr.sv"}

KEYWORDS = {"begin", "end", "if", "else", "for", "int", "unsigned", "logic", "case", "default"}


# =============================================================================
# RTL connections
# =============================================================================
def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def identifiers(expression):
    expression = re.sub(r"\.\w+", "", expression)
    expression = re.sub(r"\w+'\(", "(", expression)
    expression = re.sub(r"\d+'[sS]?[bBhHdD][0-9a-fA-F_xXzZ]+|'[01xz]", "", expression)
    names = re.findall(r"\b([A-Za-z_]\w*)\b(?!\s*\()", expression)
    return {name for name in names if name not in KEYWORDS and not name.isupper()}


def base_name(expression):
    match = re.fullmatch(r"\s*([A-Za-z_]\w*)(\s*\[[^\]]*\])*(\.\w+)*\s*", expression)
    return match.group(1) if match else None


def parse_module(path):
    text = strip_comments((ROOT / path).read_text())
    header = text[: text.index(");")]
    ports = set(re.findall(r"\b(\w+_(?:i|o|ni))\b\s*[,)\n]", header))

    instances = []
    pattern = r"\b(tnl_\w+)\s*(?:#\s*\((?:[^;]*?)\))?\s*\b(u_\w+)\s*\((.*?)\);"
    for module, name, body in re.findall(pattern, text, flags=re.S):
        connections = {}
        for line in body.splitlines():
            match = re.match(r"\s*\.(\w+)\s*\((.*)\)\s*,?\s*$", line)
            if match:
                connections[match.group(1)] = match.group(2).strip()
        instances.append((module, name, connections))

    # Glue of the parent module, from continuous and combinational assignments
    glue = {}
    statements = re.findall(r"\bassign\s+([^;]*?)\s*=\s*([^;]*);", text)
    for block in re.findall(r"always_comb\s+begin(.*?)\n  end\b", text, flags=re.S):
        statements += re.findall(r"([A-Za-z_][\w\[\]\.+\-: ]*?)\s*(?<![<>!=])=(?!=)\s*([^;]*);", block)
    for target, source in statements:
        name = base_name(target)
        if name:
            glue.setdefault(name, set()).update(identifiers(source))
    return ports, instances, glue


def read_table():
    times = {}
    throughs = []
    for number, line in enumerate(TABLE.read_text().splitlines(), 1):
        fields = line.split("#")[0].split()
        if not fields:
            continue
        if fields[0] == "through" and len(fields) == 5 and fields[4].isdigit():
            throughs.append((fields[1], fields[2], fields[3], int(fields[4])))
        elif len(fields) == 3 and fields[2].isdigit():
            times[(fields[0], fields[1])] = int(fields[2])
        else:
            sys.exit(f"port_budget: {TABLE.name} line {number} does not parse")
    return times, throughs


# =============================================================================
# Net times
# =============================================================================
def resolve(module, prefix, parent_times, table, times, errors, links):
    ports, instances, glue = parse_module(HIERARCHY[module])
    parent = prefix.rstrip("/")
    drivers = {}
    for child, name, connections in instances:
        for port, expression in connections.items():
            wire = base_name(expression)
            if port.endswith("_o") and wire:
                drivers.setdefault(wire, []).append((prefix + name, port))

    # Outputs first, so that inputs can take their drivers' times
    for child, name, connections in instances:
        path = prefix + name
        for port, expression in connections.items():
            if not port.endswith("_o"):
                continue
            wire = base_name(expression)
            given = table.get((path, port))
            if wire in parent_times and wire in ports:
                links.append(((path, port), (parent, wire), True))
                times[(path, port)] = parent_times[wire] if given is None else given
                if given is not None and given > parent_times[wire]:
                    errors.append(f"{path}.{port}: {given} ps after {parent_times[wire]} ps of {wire}")
            else:
                times[(path, port)] = DEFAULT_TIME if given is None else given

    def source_keys(name, seen):
        if name in seen:
            return set()
        seen = seen | {name}
        if name in ports and name.endswith(("_i", "_ni")):
            return {(parent, name)}
        if name in drivers:
            return set(drivers[name])
        if name in glue:
            return set().union(*[source_keys(source, seen) for source in glue[name]])
        if name.endswith("_q"):
            return {("register", name)}
        return set()

    def source_time(key):
        if key[0] == "register":
            return REGISTER_TIME
        return parent_times.get(key[1]) if key[0] == parent else times[key]

    for child, name, connections in instances:
        path = prefix + name
        for port, expression in connections.items():
            if not port.endswith(("_i", "_ni")) or port in ("clk_i", "rst_ni"):
                continue
            given = table.get((path, port))
            wire = base_name(expression)
            direct = wire is not None and (wire in drivers or (wire in ports and wire.endswith("_i")))
            keys = set().union(*[source_keys(source, set()) for source in identifiers(expression)])
            sources = [source_time(key) for key in keys]
            sources = [time for time in sources if time is not None]
            arrival = max(sources) if sources else None
            links += [((path, port), key, direct) for key in keys if key[0] != "register"]
            if direct:
                times[(path, port)] = arrival
                if given is not None and given != arrival:
                    errors.append(f"{path}.{port}: {given} ps against {arrival} ps at the other end")
            else:
                time = given if given is not None else max(DEFAULT_TIME, arrival or 0)
                times[(path, port)] = time
                if arrival is not None and time < arrival:
                    errors.append(f"{path}.{port}: {time} ps before its sources at {arrival} ps")

    # Outputs reaching a parent output through glue
    for port in ports:
        if not port.endswith("_o") or port not in glue:
            continue
        for driver in source_keys(port, set()):
            if driver in times:
                links.append(((parent, port), driver, False))
                if times[driver] > parent_times[port]:
                    errors.append(f"{driver[0]}.{driver[1]}: {times[driver]} ps after {port} at "
                                  f"{parent_times[port]} ps")

    for child, name, connections in instances:
        if child in HIERARCHY:
            child_times = {port: times[(prefix + name, port)] for port in connections
                           if (prefix + name, port) in times}
            resolve(child, prefix + name + "/", child_times, table, times, errors, links)


def budget(links=None):
    table, throughs = read_table()
    ports, _, _ = parse_module(HIERARCHY["tnl_top"])
    top_times = {port: EXTERNAL_ARRIVAL if port.endswith(("_i", "_ni")) else EXTERNAL_REQUIRED
                 for port in ports}
    times = {}
    errors = []
    resolve("tnl_top", "", top_times, table, times, errors, [] if links is None else links)

    for key in table:
        if key not in times:
            errors.append(f"{key[0]}.{key[1]}: no such connection")
    for path, source, target, delay in throughs:
        if (path, source) not in times or (path, target) not in times:
            errors.append(f"through {path} {source} {target}: no such connection")
            continue
        room = times[(path, target)] - times[(path, source)]
        if room - delay <= SETUP_UNCERTAINTY:
            errors.append(f"through {path} {source} {target}: {room} ps from port to port for {delay} ps")
    return times, errors


def run_path(run):
    for unit in HIERARCHY:
        short = unit.removeprefix("tnl_")
        if run.startswith(short + "_") and unit != "tnl_top":
            return f"u_{short}/u_{run[len(short) + 1:]}"
    return "u_" + run


# =============================================================================
# Commands
# =============================================================================
def main():
    times, errors = budget()
    for error in errors:
        print("port_budget: " + error)
    if errors:
        sys.exit(1)

    if sys.argv[1:2] == ["check"]:
        print(f"port_budget: {len(times)} unit ports, every net has one time")
    elif sys.argv[1:2] == ["tcl"] and len(sys.argv) == 4:
        path = run_path(sys.argv[2])
        ports = {port: time for (owner, port), time in times.items() if owner == path}
        if not ports:
            sys.exit(f"port_budget: no unit at {path} for run {sys.argv[2]}")
        with open(sys.argv[3], "w") as out:
            out.write(f"# Port times of {path}\n")
            for port, time in sorted(ports.items()):
                out.write(f"dict set port_time {port} {time}\n")
    else:
        sys.exit(__doc__)


if __name__ == "__main__":
    main()
