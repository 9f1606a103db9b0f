#!/usr/bin/env python3
# usage: synth_figures.py REPORT_DIR MEMORY_JSON

import json
import pathlib
import re
import sys

TARGET_PERIOD_NS = 1.739
MEMORY_LIMIT_BITS = 4096

PATH_ROW = re.compile(
    r"^\s+(\d+)\s+[0-9.]+\s+[0-9.]+\s+[0-9.]+\s+[0-9.]+\s+[v^]\s+(\S+)\s+\((\S+)\)", re.MULTILINE
)


def fail(message):
    sys.exit(f"synth_figures: {message}")


def read_text(path):
    if not path.is_file():
        fail(f"{path} not found")
    return path.read_text()


def fields(path):
    pairs = []
    for line in read_text(path).splitlines():
        words = line.split()
        if words:
            pairs.append((words[0], words[1:]))
    return pairs


def single(pairs, key, path):
    values = [value for name, value in pairs if name == key]
    if len(values) != 1 or not values[0]:
        fail(f"no '{key}' in {path}")
    return values[0][0]


def number(text, what, positive=True):
    try:
        value = float(text)
    except ValueError:
        fail(f"{what} is not a number: {text!r}")
    if positive and value <= 0:
        fail(f"{what} is {value}")
    return value


def match(pattern, text, what, path):
    found = re.search(pattern, text, re.MULTILINE)
    if not found:
        fail(f"no {what} in {path}")
    return found.group(1)


# times in the reports are in picoseconds
def setup_path(path):
    text = read_text(path)
    slack = match(r"^\s+(-?[0-9.]+)\s+slack \((?:MET|VIOLATED)\)", text, "slack", path)
    rows = PATH_ROW.findall(text.split("data arrival time")[0])
    if not rows:
        fail(f"no driven pins on the path in {path}")
    fanout, pin, _ = max(rows, key=lambda row: int(row[0]))
    return {
        "slack": number(slack, "slack", False),
        "startpoint": match(r"^Startpoint: (\S+)", text, "startpoint", path),
        "endpoint": match(r"^Endpoint: (\S+)", text, "endpoint", path),
        "cells": len(rows) - 1,
        "fanout": f"{fanout} {pin}",
    }


def flop_memories(path):
    try:
        modules = json.loads(read_text(path))["modules"]
    except (ValueError, KeyError) as error:
        fail(f"{path} cannot be read: {error}")
    sizes = []
    for module in modules.values():
        for cell in module["cells"].values():
            if cell["type"].startswith("$mem"):
                parameters = cell["parameters"]
                sizes.append(int(parameters["SIZE"], 2) * int(parameters["WIDTH"], 2))
    return sizes


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: synth_figures.py REPORT_DIR MEMORY_JSON")
    report_dir = pathlib.Path(sys.argv[1])

    # cells and macros
    cells_file = report_dir / "cells.txt"
    cells = fields(cells_file)
    design = single(cells, "design", cells_file)
    cell_total = int(number(single(cells, "cells", cells_file), "cell count"))
    flops = int(number(single(cells, "sequential", cells_file), "sequential cell count"))
    reset_fanout = int(number(single(cells, "reset_fanout", cells_file), "reset fan-out", False))
    macros = [(value[0], int(number(value[1], value[0]))) for name, value in cells if name == "macro"]
    errors = [" ".join(value) for name, value in cells if name == "library_error"]

    memories = flop_memories(pathlib.Path(sys.argv[2]))
    largest_memory = max(memories, default=0)
    if largest_memory > MEMORY_LIMIT_BITS:
        errors.append(f"a flop memory holds {largest_memory} bits")

    clock_file = report_dir / "clock.txt"
    period = number(single(fields(clock_file), "period", clock_file), "clock period")

    worst = setup_path(report_dir / "setup_path.txt")
    register = setup_path(report_dir / "register_path.txt")

    lines = [
        f"design {design}",
        f"cells {cell_total}",
        f"sequential {flops}",
    ]
    lines += [f"macro {name} {count}" for name, count in macros]
    lines += [
        f"flop_memories {len(memories)}",
        f"largest_flop_memory_bits {largest_memory}",
        f"reset_fanout {reset_fanout}",
        f"clock_period_ns {period / 1000.0:.3f}",
        f"target_period_ns {TARGET_PERIOD_NS:.3f}",
    ]
    for name, path in (("setup", worst), ("register", register)):
        lines += [
            f"{name}_slack_ns {path['slack'] / 1000.0:.3f}",
            f"{name}_minimum_period_ns {(period - path['slack']) / 1000.0:.3f}",
            f"{name}_startpoint {path['startpoint']}",
            f"{name}_endpoint {path['endpoint']}",
            f"{name}_path_cells {path['cells']}",
            f"{name}_worst_fanout {path['fanout']}",
        ]
    print("\n".join(lines))

    if errors:
        fail("; ".join(errors))


if __name__ == "__main__":
    main()
