#!/usr/bin/env python3
"""Write the late-ACK cases of the top-level testbench in dv/tests/cases/.

Each case is one voice flow on the compressing carrier whose sequence number steps back once, as
after reordering upstream. The timestamp and the IP ID step back with it, so neither offset
changes. The frames are built with scapy through the flow classes of gen_traffic.py, on fixed
seeds, in the same file format. Run from the repository root: python3 dv/scripts/gen_ack_cases.py
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_traffic  # noqa: E402
from gen_traffic import CARRIER_COMPRESS, Case, RtpFlow  # noqa: E402

COMMAND = "python3 dv/scripts/gen_ack_cases.py"
gen_traffic.COMMAND = COMMAND

# packets ahead of packet z in the rotation case, and ahead of packet A in the change case, where
# A is then the count refresh of a flow with a refresh interval of this many packets
ROTATE_SETTLE = 12
CHANGE_SETTLE = 16

# the backward step of the range case, long enough that packet Y leaves the range
RANGE_BACK_STEP = 100
RANGE_BEHIND = 7


def send(case, flow, count):
    for _ in range(count):
        case.add(0, flow.carrier, 0, 0, flow.frame(1 if flow.sent == 0 else 0))


def rotate_case():
    """Packets z and A (SN a), then a - 6 to a - 4, then a - 3 to a + 2."""
    case = Case("modes_ack_rotate", 61,
                f"voice flow of {ROTATE_SETTLE} packets, z, A (SN a), then SN a - 6 to a - 4 "
                "and a - 3 to a + 2")
    flow = RtpFlow(case.rng, CARRIER_COMPRESS, 0, 24, 160)
    send(case, flow, ROTATE_SETTLE + 2)
    flow.advance(-7)
    send(case, flow, 3 + 6)
    return case


def change_case():
    """Packet A (SN a), then a TOS change in a - 8 to a - 6, then a + 1 to a + 6 with the new TOS."""
    case = Case("modes_ack_change", 62,
                f"voice flow of {CHANGE_SETTLE} packets, A (SN a), then SN a - 8 to a - 6 with a "
                "new TOS and a + 1 to a + 6")
    flow = RtpFlow(case.rng, CARRIER_COMPRESS, 0, 24, 160)
    send(case, flow, CHANGE_SETTLE + 1)
    flow.advance(-9)
    flow.tos ^= 0x20
    send(case, flow, 3)
    flow.advance(6)
    send(case, flow, 6)
    return case


def range_case():
    """Packet Y (SN a), then a - 100 to a - 94, then a TOS change from a - 93 on, sent with
    a + 1 to a + 7."""
    last_behind = RANGE_BACK_STEP - RANGE_BEHIND + 1
    case = Case("modes_ack_range", 63,
                f"voice flow of {CHANGE_SETTLE} packets, Y (SN a), then SN a - {RANGE_BACK_STEP} "
                f"to a - {last_behind}, a - {last_behind - 1} with a new TOS and a + 1 to a + 7")
    flow = RtpFlow(case.rng, CARRIER_COMPRESS, 0, 24, 160)
    send(case, flow, CHANGE_SETTLE + 1)
    flow.advance(-RANGE_BACK_STEP - 1)
    send(case, flow, RANGE_BEHIND)
    flow.tos ^= 0x20
    send(case, flow, 1)
    flow.advance(RANGE_BACK_STEP - RANGE_BEHIND)
    send(case, flow, 7)
    return case


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="dv/tests/cases", help="output folder")
    options = parser.parse_args()
    os.makedirs(options.out, exist_ok=True)
    for case in (rotate_case(), change_case(), range_case()):
        path = case.write(options.out)
        print(f"{path}: {len(case.lines)} frames")
    return 0


if __name__ == "__main__":
    sys.exit(main())
