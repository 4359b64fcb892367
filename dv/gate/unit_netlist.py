#!/usr/bin/env python3
# =============================================================================
# unit_netlist.py : units of the whole netlist in place of their RTL
# =============================================================================

import argparse
import pathlib
import re
import sys

from split_netlist import ESCAPED, TOP, plain_name, read_modules

PORT = re.compile(r"^\s*(input|output|inout)\b[^;]*?(\w+)\s*;")

# Instances of one module that the netlist keeps apart, told apart in the
# wrapper by a parameter of the RTL module
INSTANCE_SELECT = {
    "g_load_pipe[0].": "!IS_STORE",
    "u_sta_pipe.": "IS_STORE",
}


def rtl_header(unit, rtl_dir):
    # Everything of the RTL file up to the end of its port list
    text = (rtl_dir / f"{unit}.sv").read_text()
    start = re.search(rf"^module\s+{unit}\b", text, re.MULTILINE)
    if not start:
        sys.exit(f"unit_netlist: no module {unit} in {rtl_dir}")
    depth = 0
    seen = False
    for index in range(start.end(), len(text)):
        if text[index] == "(":
            depth += 1
            seen = True
        elif text[index] == ")":
            depth -= 1
        elif text[index] == ";" and seen and depth == 0:
            break
    else:
        sys.exit(f"unit_netlist: no end of the port list of {unit}")
    header = text[start.start():index + 1]
    ports = []
    parameters = []
    for line in header.splitlines():
        line = line.split("//")[0].strip()
        if re.match(r"(input|output|inout)\b", line):
            ports.append(re.findall(r"\w+", line.rstrip(",);"))[-1])
        match = re.match(r"parameter\b[^=]*?(\w+)\s*=", line)
        if match:
            parameters.append(match.group(1))
    return text, start, header, ports, parameters


def netlist_ports(lines):
    ports = set()
    for line in lines:
        match = PORT.match(line)
        if match:
            ports.add(match.group(2))
    return ports


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("out_netlist")
    parser.add_argument("out_wrappers")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--monitor", action="store_true", help="print every port of each unit each cycle")
    parser.add_argument("--rtl-copy", action="store_true",
                        help="the wrapper holds a renamed copy of the RTL, for a run to compare with")
    args = parser.parse_args()

    modules = dict(read_modules(pathlib.Path(args.netlist).read_text()))
    names = {name: plain_name(name) for name in modules}

    def rename(match):
        return names.get("\\" + match.group(1), match.group(0))

    def children(name):
        found = []
        for line in modules[name][1:]:
            words = line.split()
            if line.startswith("  ") and words and words[0] in modules and words[0] != name:
                found.append(words[0])
        return found

    chosen = []

    def take(name):
        if name not in chosen:
            chosen.append(name)
            for child in children(name):
                take(child)

    wrappers = []
    copies = []
    for unit in args.units:
        instances = [name for name in modules if name.lstrip("\\").split("$")[0] == unit
                     and name.startswith("\\") and "$" + TOP + "." in name]
        if not instances:
            sys.exit(f"unit_netlist: no instance of {unit} in {args.netlist}")

        text, start, header, rtl_ports, parameters = rtl_header(unit, pathlib.Path(args.rtl))
        lines = [f"// {unit} from {args.netlist}\n"]
        lines.append(header + "\n\n")

        if args.rtl_copy:
            overrides = ", ".join(f".{name}({name})" for name in parameters)
            lines.append(f"  {unit}__rtl #({overrides}) u_rtl (.*);\n")
            copies.append(text[:start.start()] + re.sub(rf"^module\s+{unit}\b", f"module {unit}__rtl",
                                                        text[start.start():], count=1, flags=re.MULTILINE))
        else:
            for name in instances:
                take(name)
                missing = set(rtl_ports) - netlist_ports(modules[name])
                if missing:
                    sys.exit(f"unit_netlist: {name} lacks ports {' '.join(sorted(missing))}")
                path = name.partition("$" + TOP + ".")[2]
                if len(instances) == 1:
                    lines.append(f"  {names[name]} u_netlist (.*);\n")
                    continue
                select = [condition for prefix, condition in INSTANCE_SELECT.items() if path.startswith(prefix)]
                if len(select) != 1:
                    sys.exit(f"unit_netlist: no parameter tells {path} from the other instances of {unit}")
                block = re.sub(r"[^A-Za-z0-9]+", "_", path).strip("_")
                lines.append(f"  if ({select[0]}) begin : g_{block}\n")
                lines.append(f"    {names[name]} u_netlist (.*);\n")
                lines.append("  end\n")

        # Port trace, the same in the RTL and the netlist run, to diff
        if args.monitor:
            lines.append("\n  int unsigned monitor_cycle = 0;\n")
            lines.append("  always @(posedge clk_i) begin\n")
            lines.append("    monitor_cycle <= monitor_cycle + 1;\n")
            fields = "".join(f" {port}=%h" for port in rtl_ports)
            lines.append(f'    $display("PORTS %m %0d{fields}", monitor_cycle')
            lines.append("".join(f",\n             {port}" for port in rtl_ports) + ");\n  end\n")
        lines.append("\nendmodule\n\n")
        wrappers.append("".join(lines))
        print(f"unit_netlist: {unit} from {len(instances)} instance(s)")

    text = []
    for name in chosen:
        body = [ESCAPED.sub(rename, line) if "\\" in line else line for line in modules[name]]
        body[0] = body[0].replace(name, names[name], 1)
        text.append("".join(body))
    pathlib.Path(args.out_netlist).write_text("".join(text))
    pathlib.Path(args.out_wrappers).write_text("".join(wrappers + copies))
    print(f"unit_netlist: {len(chosen)} modules, "
          f"{sum(1 for name in chosen for line in modules[name] if '_ASAP7_75t_R ' in line)} cells")


if __name__ == "__main__":
    main()
