#!/usr/bin/env python3
# usage: synth_figures.py REPORT_DIR MEMORY_JSON... [--units INSTANCES] [--logs SYNTHESIS_LOGS]
#   [--hierarchical PARTITIONS]

import argparse
import json
import pathlib
import re
import sys

TARGET_PERIOD_NS = 1.739
MEMORY_LIMIT_BITS = 4096

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?"
PATH_ROW = re.compile(rf"^\s*((?:{NUMBER}\s+){{1,5}})([v^]\s+)?(\S.*)?$")
DRIVEN_PIN = re.compile(r"^(\S+) \((\S+)\)$")


def fail(message):
    sys.exit(f"{pathlib.Path(sys.argv[0]).stem}: {message}")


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


# Times in the reports are in picoseconds. Every line of a path must parse, and with
# several path groups in one report the worst path is taken.
def one_path(text, path):
    slack = match(r"^\s+(-?[0-9.]+)\s+slack \((?:MET|VIOLATED)\)", text, "slack", path)
    lines = text.split("data arrival time")[0].splitlines()
    rule = [index for index, line in enumerate(lines) if line.startswith("-----")]
    if not rule:
        fail(f"no path table in {path}")
    driven = []
    for line in lines[rule[0] + 1 : -1]:
        row = PATH_ROW.match(line)
        if not row:
            fail(f"unparsed line in {path}: {line!r}")
        values = row.group(1).split()
        if len(values) == 5:
            pin = DRIVEN_PIN.match(row.group(3) or "")
            if not pin:
                fail(f"unparsed pin in {path}: {line!r}")
            driven.append((int(float(values[0])), pin.group(1)))
    if not driven:
        fail(f"no driven pins on the path in {path}")
    fanout, pin = max(driven, key=lambda row: row[0])
    group = re.search(r"^Path Group: (\S+)", text, re.MULTILINE)
    return {
        "slack": number(slack, "slack", False),
        "startpoint": match(r"^Startpoint: (\S+)", text, "startpoint", path),
        "endpoint": match(r"^Endpoint: (\S+)", text, "endpoint", path),
        "group": group.group(1) if group else None,
        "cells": len(driven) - 1,
        "fanout": f"{fanout} {pin}",
    }


def all_paths(path):
    parts = read_text(path).split("Startpoint: ")[1:]
    if not parts:
        fail(f"no path in {path}")
    return [one_path("Startpoint: " + part, path) for part in parts]


def setup_path(path):
    return min(all_paths(path), key=lambda found: found["slack"])


# Each unit instance is a path group of its own in the linked design.
def unit_register_paths(path, units):
    paths = {}
    for found in all_paths(path):
        if found["group"] in units:
            if found["group"] in paths:
                fail(f"two paths of group {found['group']} in {path}")
            paths[found["group"]] = found
    missing = sorted(set(units) - set(paths))
    if missing:
        fail(f"no register-to-register path into {' '.join(missing)} in {path}")
    return paths


def bus_name(name):
    name = re.sub(r"\$_[A-Z0-9_]+_$", "", name)
    return re.sub(r"\[[0-9]+\]", "[*]", name)


# Failing endpoints by the unit they end in and the register or port they start at,
# each group with its worst path, in the same order in both files.
def failing_groups(report_dir, units, failing_total):
    groups_file = report_dir / "failing_groups.txt"
    paths_file = report_dir / "failing_paths.txt"
    groups = []
    for name, value in fields(groups_file):
        if name != "group" or len(value) != 3:
            fail(f"unparsed line in {groups_file}: {name} {' '.join(value)}")
        groups.append((value[0], value[1], int(number(value[2], f"endpoints of group {value[0]} {value[1]}"))))
    paths = all_paths(paths_file) if groups else []
    if len(paths) != len(groups):
        fail(f"{len(groups)} groups in {groups_file} and {len(paths)} paths in {paths_file}")
    if sum(count for _, _, count in groups) != failing_total:
        fail(f"the groups of {groups_file} hold {sum(count for _, _, count in groups)} endpoints, not {failing_total}")
    for (unit, start, _), found in zip(groups, paths):
        if unit != "other" and unit not in units:
            fail(f"unknown unit {unit} in {groups_file}")
        if bus_name(found["startpoint"]) != start or (unit != "other" and found["group"] != unit):
            fail(f"the path of group {unit} {start} in {paths_file} starts at {found['startpoint']}")
        if found["slack"] >= 0:
            fail(f"the path of group {unit} {start} in {paths_file} does not fail")
    return [(unit, start, count, found) for (unit, start, count), found in zip(groups, paths)]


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


def unit_paths(report_dir, units):
    units_file = report_dir / "units.txt"
    counts = {}
    cells = {}
    failing = {}
    for name, value in fields(units_file):
        if name == "unit" and len(value) == 4:
            counts[value[0]] = int(number(value[1], f"endpoints of {value[0]}", False))
            cells[value[0]] = int(number(value[2], f"cells of {value[0]}", False))
            failing[value[0]] = int(number(value[3], f"failing endpoints of {value[0]}", False))
        elif name == "other" and len(value) == 2:
            failing[name] = int(number(value[1], "failing endpoints outside the units", False))
        else:
            fail(f"unparsed line in {units_file}: {name} {' '.join(value)}")
    if "other" not in failing:
        fail(f"no 'other' line in {units_file}")
    if sorted(counts) != sorted(units):
        fail(f"{units_file} names {sorted(counts)}, expected {sorted(units)}")
    paths = {}
    for unit in units:
        if counts[unit] == 0:
            fail(f"no timing endpoint inside {unit}")
        paths[unit] = setup_path(report_dir / f"unit_{unit}.txt")
        paths[unit]["unit_cells"] = cells[unit]
        paths[unit]["failing"] = failing[unit]
        if (paths[unit]["slack"] < 0) != (failing[unit] > 0):
            fail(f"{unit}: worst slack {paths[unit]['slack']} and {failing[unit]} failing endpoints disagree")
    return paths, sum(failing.values())


def abc_scripts(logs):
    scripts = []
    for log in logs:
        path = pathlib.Path(log)
        found = re.findall(r"^Using ABC (\S+) script\.", read_text(path), re.MULTILINE)
        if not found:
            fail(f"no ABC script named in {path}")
        scripts.append((path.parent.parent.name, found[-1]))
    return scripts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("report_dir", type=pathlib.Path)
    parser.add_argument("memory_json", nargs="+", type=pathlib.Path)
    parser.add_argument("--units", default="")
    parser.add_argument("--logs", default="")
    parser.add_argument("--hierarchical", default=None)
    arguments = parser.parse_args()
    report_dir = arguments.report_dir

    # cells and macros
    cells_file = report_dir / "cells.txt"
    cells = fields(cells_file)
    design = single(cells, "design", cells_file)
    cell_total = int(number(single(cells, "cells", cells_file), "cell count"))
    flops = int(number(single(cells, "sequential", cells_file), "sequential cell count"))
    reset_fanout = int(number(single(cells, "reset_fanout", cells_file), "reset fan-out", False))
    macros = [(value[0], int(number(value[1], value[0]))) for name, value in cells if name == "macro"]
    errors = [" ".join(value) for name, value in cells if name == "library_error"]

    memories = [size for path in arguments.memory_json for size in flop_memories(path)]
    largest_memory = max(memories, default=0)
    if largest_memory > MEMORY_LIMIT_BITS:
        errors.append(f"a flop memory holds {largest_memory} bits")

    clock_file = report_dir / "clock.txt"
    period = number(single(fields(clock_file), "period", clock_file), "clock period")

    worst = setup_path(report_dir / "setup_path.txt")
    register = setup_path(report_dir / "register_path.txt")
    units, failing = unit_paths(report_dir, arguments.units.split()) if arguments.units else ({}, None)
    if units:
        unit_registers = unit_register_paths(report_dir / "register_path.txt", list(units))
        groups = failing_groups(report_dir, list(units), failing)
    scripts = abc_scripts(arguments.logs.split())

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
    for module, script in scripts:
        lines.append(f"abc_script {module} {script}")
    if failing is not None:
        lines.append(f"failing_endpoints {failing}")
    if arguments.hierarchical is not None:
        lines.append(f"hierarchical_partitions {arguments.hierarchical or 'none'}")
    for unit, path in units.items():
        lines += [
            f"unit {unit} cells {path['unit_cells']}",
            f"unit {unit} minimum_period_ns {(period - path['slack']) / 1000.0:.3f}",
            f"unit {unit} failing_endpoints {path['failing']}",
            f"unit {unit} startpoint {path['startpoint']}",
            f"unit {unit} endpoint {path['endpoint']}",
            f"unit {unit} path_cells {path['cells']}",
            f"unit {unit} worst_fanout {path['fanout']}",
        ]
        register = unit_registers[unit]
        lines += [
            f"unit {unit} register_minimum_period_ns {(period - register['slack']) / 1000.0:.3f}",
            f"unit {unit} register_startpoint {register['startpoint']}",
            f"unit {unit} register_endpoint {register['endpoint']}",
            f"unit {unit} register_path_cells {register['cells']}",
            f"unit {unit} register_worst_fanout {register['fanout']}",
        ]
    if units:
        for unit, start, count, path in sorted(groups, key=lambda group: (group[3]["slack"], group[0], group[1])):
            lines.append(
                f"failing_group {unit} {start} endpoints {count}"
                f" minimum_period_ns {(period - path['slack']) / 1000.0:.3f}"
                f" endpoint {path['endpoint']} path_cells {path['cells']} worst_fanout {path['fanout']}"
            )
    print("\n".join(lines))

    if errors:
        fail("; ".join(errors))


if __name__ == "__main__":
    main()
