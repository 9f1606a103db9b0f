#!/usr/bin/env python3
# usage: netlist_ports.py NETLIST MODULE CONTROL_OUTPUTS

import pathlib
import re
import sys

CLOCK = "clk"
RESET = "rst_n"
HIGH_WHEN_IDLE = re.compile(r"(ready|pipe_en|init_done)$")
MODULE_START = re.compile(r"^\s*module\s+\\?(\S+?)\s*\(")
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?\\?([\w$]+)\s*;")


def fail(message):
    sys.exit(f"{pathlib.Path(sys.argv[0]).stem}: {message}")


def read_ports(netlist, module):
    ports = {}
    found = False
    if not pathlib.Path(netlist).is_file():
        fail(f"{netlist} not found")
    with open(netlist) as text:
        for line in text:
            if not found:
                match = MODULE_START.match(line)
                found = bool(match) and match.group(1) == module
                continue
            if line.lstrip().startswith("endmodule"):
                break
            match = PORT.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                if direction == "inout":
                    fail(f"{module} has an inout port {name}")
                ports[name] = (direction, int(msb or 0), int(lsb or 0))
    if not found:
        fail(f"module {module} not found in {netlist}")
    if not ports:
        fail(f"no ports read for {module} from {netlist}")
    return ports


def read_classes(path, module):
    classes = {}
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        words = line.split("#")[0].split()
        if not words or words[0] != module:
            continue
        if len(words) != 3:
            fail(f"{path}:{number}: expected module, output and class")
        name, kind = words[1], words[2]
        if not (kind in ("all", "data") or re.fullmatch(r"top[1-9][0-9]*", kind)):
            fail(f"{path}:{number}: unknown class {kind}")
        if name in classes:
            fail(f"{path}:{number}: {name} listed twice")
        classes[name] = kind
    return classes


def main():
    if len(sys.argv) != 4:
        fail("usage: netlist_ports.py NETLIST MODULE CONTROL_OUTPUTS")
    netlist, module, class_file = sys.argv[1:]
    ports = read_ports(netlist, module)
    classes = read_classes(class_file, module)

    for name in (CLOCK, RESET):
        if ports.get(name, ("",))[0] != "input":
            fail(f"{module} has no input {name}")
    outputs = [name for name, port in ports.items() if port[0] == "output"]
    unlisted = [name for name in outputs if name not in classes]
    if unlisted:
        fail(f"outputs of {module} not in {class_file}: {' '.join(unlisted)}")
    missing = [name for name in classes if name not in outputs]
    if missing:
        fail(f"listed outputs not in the netlist of {module}: {' '.join(missing)}")

    lines = []
    for name, (direction, msb, lsb) in ports.items():
        if name in (CLOCK, RESET):
            continue
        width = abs(msb - lsb) + 1
        kind = "logic" if direction == "input" else "wire"
        lines.append(f"{kind} [{width - 1}:0] {name};")
    lines.append("")

    lines.append("initial begin")
    for name, (direction, _, _) in ports.items():
        if direction == "input" and name not in (CLOCK, RESET):
            value = "'1" if HIGH_WHEN_IDLE.search(name) else "'0"
            lines.append(f"  {name} = {value};")
    lines.append("end")
    lines.append("")

    connections = [f"    .{name}({name})" for name in ports]
    lines.append(f"{module} dut (")
    lines.append(",\n".join(connections))
    lines.append(");")
    lines.append("")

    lines.append("task automatic check_outputs(input string phase);")
    checked = 0
    for name in outputs:
        kind = classes[name]
        if kind == "data":
            continue
        width = abs(ports[name][1] - ports[name][2]) + 1
        low = 0 if kind == "all" else width - min(width, int(kind[3:]))
        lines.append(f"  check_output(phase, {checked}, \"{name}\", $isunknown({name}[{width - 1}:{low}]));")
        checked += 1
    lines.append("endtask")
    lines.append("")
    lines.append(f"localparam int CONTROL_OUTPUTS = {checked};")
    lines.append(f"localparam string UNIT = \"{module}\";")
    if checked == 0:
        fail(f"no control output of {module} in {class_file}")
    print("\n".join(lines))


main()
