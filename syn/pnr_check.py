#!/usr/bin/env python3
"""Layout check of one block: reads the flow's reports and fails on anything unmet."""
import argparse
import collections
import fnmatch
import re
import sys
from pathlib import Path

MACROS = ("fakeregfile_128x64", "fakeregfile_64x64", "fakeregfile_32x46")
PHYSICAL = ("TAPCELL", "FILLER", "DECAP")
# cells whose fast-corner timing groups do not match the slow corner's, so BC skips them
BC_UNTIMED = ("XOR2x*_ASAP7*", "XNOR2x*_ASAP7*")


def fail(text):
    raise SystemExit(text)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def worst_slack(path):
    slacks = [float(value) for value in
              re.findall(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", read(path), re.M)]
    if not slacks:
        fail(f"no path with a slack in {path}")
    return min(slacks)


def route_faults(reports, logs):
    drc = reports / "5_route_drc.rpt"
    if drc.is_file():
        return len(re.findall(r"^\s*violation type", drc.read_text(), re.M))
    counts = re.findall(r"[Nn]umber of violations\s*=\s*(\d+)", read(logs / "5_2_route.log"))
    if not counts:
        fail("no violation count in the detailed route log")
    return int(counts[-1])


def netlist_ports_and_cells(path):
    text = read(path)
    header = re.search(r"^module\s+\S+\s*\(.*?\);(.*?)^endmodule", text, re.M | re.S)
    if not header:
        fail(f"no module in {path}")
    body = header.group(1)
    ports = {"input": [], "output": []}
    for direction, left, right, names in re.findall(
            r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([^;]+);", body, re.M):
        for name in (name.strip() for name in names.split(",")):
            name = name.lstrip("\\")
            if left:
                low, high = sorted((int(left), int(right)))
                ports[direction] += [f"{name}[{bit}]" for bit in range(low, high + 1)]
            else:
                ports[direction].append(name)
    cells = collections.Counter(re.findall(
        r"^\s*([A-Za-z_]\w*)\s+\\?\S+\s*\(", body, re.M))
    for keyword in ("input", "output", "wire", "assign", "module"):
        cells.pop(keyword, None)
    return ports, cells


def port_lists(line):
    names = []
    for group in re.findall(r"\[get_ports\s+(\{[^}]*\}|\S+?)\]", line):
        names += group.strip("{}").split()
    return [name.replace("\\", "") for name in names]


def delays(sdc_text, command):
    found = {"min": set(), "max": set()}
    for line in sdc_text.splitlines():
        if not line.startswith(command + " "):
            continue
        sides = [side for side in ("min", "max") if f" -{side}" in line] or ["min", "max"]
        for side in sides:
            found[side].update(port_lists(line))
    return found


def covered(port, patterns):
    bus = port.split("[")[0]
    return any(port == pattern or bus == pattern or fnmatch.fnmatchcase(port, pattern)
               for pattern in patterns)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", required=True)
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--flow-status", type=int, required=True)
    parser.add_argument("--seconds", type=int, required=True)
    parser.add_argument("--clock", default="clk")
    args = parser.parse_args()

    results = args.work / "results/asap7" / args.top / "base"
    reports = args.work / "reports/asap7" / args.top / "base"
    logs = args.work / "logs/asap7" / args.top / "base"
    block = args.block
    checks = []

    def check(name, passed, figure):
        checks.append(passed)
        print(f"pnr {block} {name}: {figure}: {'pass' if passed else 'fail'}")

    check("flow", args.flow_status == 0,
          f"exit {args.flow_status} after {args.seconds // 60} min {args.seconds % 60} s")

    for corner in ("WC", "BC"):
        for side in ("setup", "hold"):
            try:
                slack = worst_slack(reports / f"6_timing_{corner}_{side}.rpt")
                check(f"{corner} {side}", slack >= 0, f"worst slack {slack:.2f} ps")
            except SystemExit as error:
                check(f"{corner} {side}", False, str(error))

    try:
        faults = route_faults(reports, logs)
        check("route DRC", faults == 0, f"{faults} faults")
    except SystemExit as error:
        check("route DRC", False, str(error))

    try:
        match = re.search(r"unrouted nets (\d+)", read(reports / "6_unrouted.rpt"))
        if not match:
            fail("no count in 6_unrouted.rpt")
        check("unrouted", int(match.group(1)) == 0, f"{match.group(1)} nets")
    except SystemExit as error:
        check("unrouted", False, str(error))

    try:
        ports, cells = netlist_ports_and_cells(results / "6_final.v")
        sdc = read(results / "6_final.sdc")
        inputs = [port for port in ports["input"] if port != args.clock]
        missing = []
        for command, names in (("set_input_delay", inputs),
                               ("set_output_delay", ports["output"])):
            found = delays(sdc, command)
            for side in ("min", "max"):
                missing += [f"{name} ({side})" for name in names
                            if not covered(name, found[side])]
        untimed = [line for line in sdc.splitlines()
                   if line.startswith("set_false_path") and "get_ports" in line]
        figure = (f"{len(inputs)} inputs and {len(ports['output'])} outputs, "
                  f"{len(missing)} without a min and max delay, "
                  f"{len(untimed)} false paths from ports")
        if missing:
            figure += ", first " + ", ".join(missing[:3])
        check("port delays", not missing and not untimed, figure)
        logic = sum(count for cell, count in cells.items()
                    if not cell.startswith(PHYSICAL))
        macros = ", ".join(f"{cells[macro]} {macro}" for macro in MACROS if cells[macro])
        print(f"pnr {block} size: {logic} cells, macros: {macros or 'none'}")
        untimed_cells = sum(count for cell, count in cells.items()
                            if any(fnmatch.fnmatchcase(cell, pattern) for pattern in BC_UNTIMED))
        check("BC timed cells", untimed_cells == 0,
              f"{untimed_cells} XOR2 or XNOR2 cells, which BC would not time")
    except SystemExit as error:
        check("port delays", False, str(error))

    passed = all(checks)
    print(f"pnr {block} layout: {'pass' if passed else 'fail'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
