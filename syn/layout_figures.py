#!/usr/bin/env python3
# usage: layout_figures.py REPORT_DIR [--drc ROUTER_DRC_REPORT] [--signoff]

import argparse
import pathlib
import re
import sys

from synth_figures import TARGET_PERIOD_NS, all_paths, fail, fields, number, read_text, setup_path, single

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
ASYNC_CHECKS = ("recovery", "removal")
AREA_KEYS = ("stage", "pins", "die_um", "core_area_um2", "cell_area_um2", "macro_area_um2")

POWER_GROUP = re.compile(r"^(\w+)\s+((?:\S+\s+){3}\S+)\s+(\S+)%$")
POWER_SHARE = re.compile(r"^\s+(?:\S+%\s*)+$")
POWER_HEADER = re.compile(r"^(?:Group\s+Internal\s+Switching\s+Leakage\s+Total|\s+Power\s+Power\s+Power\s+Power \(Watts\)|-+)$")
DRC_LINE = re.compile(r"^(?:violation type: .+|\s+srcs: .*|\s+bbox = .+|\s+congestion information: .*)$")


def key_values(path, keys):
    found = {}
    for name, value in fields(path):
        if name not in keys or not value or name in found:
            fail(f"unparsed line in {path}: {name} {' '.join(value)}")
        found[name] = value
    missing = [key for key in keys if key not in found]
    if missing:
        fail(f"no {', '.join(missing)} in {path}")
    return found


def power(path):
    total = None
    for line in read_text(path).splitlines():
        if not line.strip() or POWER_HEADER.match(line) or POWER_SHARE.match(line):
            continue
        row = POWER_GROUP.match(line)
        if not row:
            fail(f"unparsed line in {path}: {line!r}")
        values = [number(value, f"{row.group(1)} power in {path}", False) for value in row.group(2).split()]
        if row.group(1) == "Total":
            total = values[3]
    if total is None:
        fail(f"no total power in {path}")
    return total


# Each violation of the router's report starts with its type line.
def drc_count(path):
    count = 0
    for line in read_text(path).splitlines():
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            fail(f"unparsed line in {path}: {line!r}")
        if line.startswith("violation type:"):
            count += 1
    return count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("report_dir", type=pathlib.Path)
    parser.add_argument("--drc", type=pathlib.Path)
    parser.add_argument("--signoff", action="store_true")
    arguments = parser.parse_args()
    report_dir = arguments.report_dir

    # cells and macros
    cells_file = report_dir / "cells.txt"
    cells = fields(cells_file)
    for name, value in cells:
        if name not in ("design", "cells", "sequential", "reset_fanout", "macro", "library_error"):
            fail(f"unparsed line in {cells_file}: {name} {' '.join(value)}")
    design = single(cells, "design", cells_file)
    cell_total = int(number(single(cells, "cells", cells_file), "cell count"))
    flops = int(number(single(cells, "sequential", cells_file), "sequential cell count", False))
    macros = [(value[0], int(number(value[1], value[0]))) for name, value in cells if name == "macro"]
    errors = [" ".join(value) for name, value in cells if name == "library_error"]

    # area and utilization
    area_file = report_dir / "area.txt"
    area = key_values(area_file, AREA_KEYS)
    stage = area["stage"][0]
    if stage not in ("placed", "routed"):
        fail(f"unknown stage {stage} in {area_file}")
    if len(area["die_um"]) != 2:
        fail(f"no die size in {area_file}")
    die_x, die_y = (number(value, "die size") for value in area["die_um"])
    pins = int(number(area["pins"][0], "pin count"))
    core_area = number(area["core_area_um2"][0], "core area")
    cell_area = number(area["cell_area_um2"][0], "cell area")
    macro_area = number(area["macro_area_um2"][0], "macro area", False)
    utilization = 100.0 * (cell_area + macro_area) / core_area

    # timing per check and corner
    clock_file = report_dir / "clock.txt"
    clock = key_values(clock_file, ("period", "max_failing_endpoints", "min_failing_endpoints"))
    period = number(clock["period"][0], "clock period")
    violations = {
        min_max: int(number(clock[f"{min_max}_failing_endpoints"][0], f"failing {min_max} endpoints", False))
        for min_max in ("max", "min")
    }
    failing_file = report_dir / "failing_endpoints.txt"
    failing_pins = {(check, corner): set() for check in CHECKS for corner in CORNERS}
    for name, value in fields(failing_file):
        if name not in CHECKS or len(value) != 3 or value[0] not in CORNERS:
            fail(f"unparsed line in {failing_file}: {name} {' '.join(value)}")
        if number(value[2], f"slack of {value[1]}", False) < 0:
            failing_pins[name, value[0]].add(value[1])
    slack = {}
    failing = {}
    for check in CHECKS:
        for corner in CORNERS:
            path_file = report_dir / f"{check}_{corner}.txt"
            paths = all_paths(path_file)
            if any((found["group"] == "asynchronous") != (check in ASYNC_CHECKS) for found in paths):
                fail(f"a path of the wrong group in {path_file}")
            slack[check, corner] = min(paths, key=lambda found: found["slack"])
            corner_failing = len(failing_pins[check, corner])
            if (slack[check, corner]["slack"] < 0) != (corner_failing > 0):
                fail(f"{check} slack {slack[check, corner]['slack']} and {corner_failing} failing endpoints "
                     f"disagree at {corner}")
        failing[check] = len(set.union(*(failing_pins[check, corner] for corner in CORNERS)))
    for min_max, checks in (("max", ("setup", "recovery")), ("min", ("hold", "removal"))):
        if sum(failing[check] for check in checks) != violations[min_max]:
            fail(f"{' and '.join(checks)} fail at {' and '.join(str(failing[check]) for check in checks)} "
                 f"endpoints, the timer counts {violations[min_max]}")
    register = setup_path(report_dir / "register_path.txt")
    met = sum(violations.values()) == 0 and abs(period / 1000.0 - TARGET_PERIOD_NS) < 1e-6

    power_total = {corner: power(report_dir / f"power_{corner}.txt") for corner in CORNERS}

    lines = [
        f"design {design}",
        f"stage {stage}",
        f"cells {cell_total}",
        f"sequential {flops}",
    ]
    lines += [f"macro {name} {count}" for name, count in macros]
    lines += [
        f"pins {pins}",
        f"die_um {die_x:.3f} x {die_y:.3f}",
        f"cell_area_um2 {cell_area:.1f}",
        f"macro_area_um2 {macro_area:.1f}",
        f"utilization_percent {utilization:.1f}",
        f"clock_period_ns {period / 1000.0:.3f}",
    ]
    for check in CHECKS:
        for corner in CORNERS:
            lines.append(f"{check}_slack_{corner}_ns {slack[check, corner]['slack'] / 1000.0:.3f}")
        for corner in CORNERS:
            lines.append(f"{check}_failing_endpoints_{corner} {len(failing_pins[check, corner])}")
        lines.append(f"{check}_failing_endpoints {failing[check]}")
    lines += [
        f"register_setup_slack_WC_ns {register['slack'] / 1000.0:.3f}",
        f"register_startpoint {register['startpoint']}",
        f"register_endpoint {register['endpoint']}",
        f"setup_startpoint_WC {slack['setup', 'WC']['startpoint']}",
        f"setup_endpoint_WC {slack['setup', 'WC']['endpoint']}",
        f"recovery_startpoint_WC {slack['recovery', 'WC']['startpoint']}",
        f"recovery_endpoint_WC {slack['recovery', 'WC']['endpoint']}",
        f"removal_startpoint_BC {slack['removal', 'BC']['startpoint']}",
        f"removal_endpoint_BC {slack['removal', 'BC']['endpoint']}",
        f"period_met {'yes' if met else 'no'}",
    ]
    lines += [f"power_{corner}_mw {power_total[corner] * 1000.0:.3f}" for corner in CORNERS]

    clean = met
    if stage == "routed":
        routing_file = report_dir / "routing.txt"
        routing = key_values(routing_file, ("routed", "antenna_nets"))
        routed = int(number(routing["routed"][0], "routed flag", False))
        antenna = int(number(routing["antenna_nets"][0], "antenna violations", False))
        if arguments.drc is None:
            fail("a routed design needs the router's DRC report (--drc)")
        drc = drc_count(arguments.drc)
        lines += [
            f"all_nets_routed {'yes' if routed else 'no'}",
            f"drc_violations {drc}",
            f"antenna_nets {antenna}",
        ]
        clean = clean and routed and drc == 0 and antenna == 0
    if arguments.signoff:
        lines.append(f"signoff {'pass' if clean and not errors else 'fail'}")
    print("\n".join(lines))

    if errors:
        fail("; ".join(errors))
    if arguments.signoff and not clean:
        fail("the design does not meet sign-off")


if __name__ == "__main__":
    main()
