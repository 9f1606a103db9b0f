#!/usr/bin/env python3
# usage: pnr_summary.py PNR_BUILD UNIT...

import pathlib
import sys

from synth_figures import fail, fields

STAGES = (
    ("1_2_yosys.v", "synthesized"),
    ("2_1_floorplan.odb", "floorplanned"),
    ("2_4_floorplan_pdn.odb", "power grid"),
    ("3_2_place_iop.odb", "pins placed"),
    ("3_3_place_gp.odb", "globally placed"),
    ("3_place.odb", "placed"),
    ("4_cts.odb", "clock tree"),
    ("5_1_grt.odb", "globally routed"),
    ("5_route.odb", "detail routed"),
    ("6_final.odb", "final"),
)
COLUMNS = ("cells", "setup_slack_WC_ns", "hold_slack_BC_ns", "recovery_slack_WC_ns", "removal_slack_BC_ns",
           "setup_failing_endpoints", "hold_failing_endpoints", "all_nets_routed", "drc_violations",
           "antenna_nets")


def reached(work, unit):
    results = work / "results" / "asap7" / unit / "base"
    last = "not started"
    for name, stage in STAGES:
        if (results / name).exists():
            last = stage
    return last


def main():
    if len(sys.argv) < 3:
        fail("usage: pnr_summary.py PNR_BUILD UNIT...")
    build = pathlib.Path(sys.argv[1])
    units = sys.argv[2:]
    print("unit stage signoff " + " ".join(COLUMNS))
    passed = 0
    for unit in units:
        work = build / unit
        report = work / "report.txt"
        values = {}
        if report.exists():
            for name, value in fields(report):
                values.setdefault(name, " ".join(value))
        signoff = values.get("signoff", "fail")
        if signoff == "pass":
            passed += 1
        stage = "reported" if "signoff" in values else reached(work, unit)
        print(f"{unit} {stage.replace(' ', '_')} {signoff} " + " ".join(values.get(column, "-") for column in COLUMNS))
    print(f"units_passed {passed} of {len(units)}")
    if passed != len(units):
        sys.exit(1)


if __name__ == "__main__":
    main()
