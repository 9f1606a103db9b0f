#!/usr/bin/env python3
"""Write the timestamp jump, refresh commit, decompression length and checksum flag cases in
dv/tests/cases/.

The frames come from scapy through the flow classes of gen_traffic.py. The jump case also gets an
expectation file with the packet type and format each frame must take, from the width rule of
gen_traffic_profiles.py. Run from the repository root: python3 dv/scripts/gen_rule_cases.py
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_traffic import Case, RtpFlow  # noqa: E402
from gen_traffic_profiles import LSB_FORMATS, WidthRule, write_expected  # noqa: E402
import gen_traffic  # noqa: E402
import gen_traffic_profiles  # noqa: E402

COMMAND = "python3 dv/scripts/gen_rule_cases.py"

# jump carriers: loss window, smallest k_sn, smallest k_ts and the formats of the mask; the
# masks offer k_ts 0 alone, then 4 and 8, then 16, then 32
JUMP_PROFILES = {
    36: (3, 2, 4, list(range(2, 12))),
    37: (3, 2, 4, list(range(2, 14))),
    38: (1, 2, 4, list(range(2, 15))),
    39: (3, 2, 4, list(range(2, 16))),
}
JUMP_STRIDE = 1

# silences in strides on top of the regular step of one
JUMPS = (0xFFFF, 0x10000, 0x10001, 0x20000, 0x30000, 0x100000, 0x7FFF0000, 0x12345678, 40000,
         70000)

# refresh carrier and the packets of each flow in each phase; the test commits a new N between
# phases
CARRIER_REFRESH = 23
REFRESH_PHASES = ((3, 6, 9), (12, 12, 12), (45, 45, 45), (5, 5, 5), (8, 8, 8))

# compressing carriers of the length case, short frames with the length inferred and long ones
# with it carried, and their packet length limits at the far end
LENGTH_CARRIERS = {40: 150, 41: 300}
LENGTH_PHASES = (10, 8, 3, 3, 8, 1, 1)


def ctx_ts_jumps():
    case = Case("ctx_ts_jumps", 40,
                "one IPv4/UDP/RTP flow with a stride of one on each jump carrier, whose TS_scaled "
                "jumps by 2**16 - 1, 2**16, 2**16 + 1, multiples of 2**16 and large amounts in "
                "silences; the expected packet type and format are in ctx_ts_jumps_expect.txt")
    rng = case.rng
    flows = []
    for carrier, (window, min_sn, min_ts, mask) in JUMP_PROFILES.items():
        flow = RtpFlow(rng, carrier, 0, 24, JUMP_STRIDE)
        jumps = list(JUMPS)
        rng.shuffle(jumps)
        plan = [None] * 6
        for jump in jumps:
            plan += [jump] + [None] * (2 * window + 2)
        flows.append((flow, WidthRule(window, min_sn, min_ts, mask), plan))
    expected = []
    for number in range(max(len(plan) for _, _, plan in flows)):
        for flow, rule, plan in flows:
            if number >= len(plan):
                continue
            if plan[number]:
                flow.silence(plan[number])
            expected.append(rule.packet(flow.seq, flow.ts // JUMP_STRIDE, flow.ip_id))
            case.add(0, flow.carrier, 0, rng.choice((0, 1)), flow.frame())
    # a jump no offered width covers goes out whole, or as an IR-DYN where no format carries 32
    used = {}
    for (kind, index), (_, carrier, _, _, _) in zip(expected, case.lines):
        used.setdefault(carrier, set()).add(kind if index is None else LSB_FORMATS[index][1])
    for carrier, (_, _, _, mask) in JUMP_PROFILES.items():
        assert (32 in used[carrier]) == (15 in mask), carrier
        assert ("ir_dyn" in used[carrier]) == (15 not in mask), carrier
    case.expected = expected
    return case


def ctx_refresh_commit():
    case = Case("ctx_refresh_commit", 41,
                "three regular IPv4/UDP/RTP flows on the refreshing carrier in five phases; the "
                "first phase sends 3, 6 and 9 packets, so the flows reach a new N from below, at "
                "and above it")
    rng = case.rng
    flows = [RtpFlow(rng, CARRIER_REFRESH, 0, 24, 160), RtpFlow(rng, CARRIER_REFRESH, 8, 40, 160),
             RtpFlow(rng, CARRIER_REFRESH, 18, 20, 160, checksum=False)]
    for counts in REFRESH_PHASES:
        left = list(counts)
        while any(left):
            for index, flow in enumerate(flows):
                if left[index]:
                    left[index] -= 1
                    case.add(0, flow.carrier, 0, rng.choice((0, 0, 2)), flow.frame())
    return case


def ctx_decomp_length():
    case = Case("ctx_decomp_length", 42,
                "IPv4/UDP/RTP flows with and without the UDP checksum on two compressing carriers, "
                "IP packets one below, at, one and two above the far end's limit after two IRs "
                "within it, in seven phases")
    rng = case.rng
    flows = []
    for carrier in LENGTH_CARRIERS:
        flows += [RtpFlow(rng, carrier, 0, 0, 160),
                  RtpFlow(rng, carrier, 8, 0, 160, checksum=False)]
    sent = [0] * len(flows)
    for phase, count in enumerate(LENGTH_PHASES):
        for number in range(count):
            for index, flow in enumerate(flows):
                limit = LENGTH_CARRIERS[flow.carrier]
                if sent[index] < 2:
                    offset = -sent[index]
                elif phase == 5:
                    offset = 1
                elif phase == 6:
                    offset = 0
                else:
                    offset = (-1, 0, 1, 2)[(sent[index] + index) % 4]
                flow.payload_bytes = limit + offset - 40
                sent[index] += 1
                case.add(0, flow.carrier, 0, rng.choice((0, 0, 1)), flow.frame())
    return case


# checksum flag case: flag changes at the phase starts, TOS changes in the middle of each phase,
# twins on a compressing carrier that is not fed back, and the loss window of the profile
FLAG_CARRIER_TWIN = 44
FLAG_PHASE_PACKETS = 12
FLAG_PHASES = 3
FLAG_TOS_CHANGE = 6
FLAG_WINDOW = 2
UDP_CHECKSUM_AT = 26


def flag_offset(number, index):
    """IP packet length against the far end's limit. IRs and IR-DYNs stay within it, the first
    compressed packet after the IRs of a flag change sits at the limit and the next one over it."""
    position = number % FLAG_PHASE_PACKETS
    if number < FLAG_WINDOW or position < FLAG_WINDOW:
        return -(position % 2)
    if FLAG_TOS_CHANGE <= position < FLAG_TOS_CHANGE + FLAG_WINDOW:
        return -(position % 2)
    if position == FLAG_WINDOW:
        return 0
    if position == FLAG_WINDOW + 1:
        return 1
    return (-1, 0, 1, 2)[(number + index) % 4]


def ctx_decomp_flag():
    case = Case("ctx_decomp_flag", 43,
                "IPv4/UDP/RTP flows on the two length carriers whose UDP checksum flag changes at "
                "packets 12 and 24, with a TOS change at packets 6 and 18, and a twin of each on "
                "carrier 44 with the flag the other way; the IP packet lengths sit one below, at, "
                "one and two above the far end's limit")
    rng = case.rng
    flows = []
    for carrier in LENGTH_CARRIERS:
        flows += [(RtpFlow(rng, carrier, 0, 0, 160), True),
                  (RtpFlow(rng, carrier, 8, 0, 160), False)]
    for phase in range(FLAG_PHASES):
        twins = []
        for index, (flow, first_flag) in enumerate(flows):
            flag = first_flag != (phase % 2 == 1)
            limit = LENGTH_CARRIERS[flow.carrier]
            for position in range(FLAG_PHASE_PACKETS):
                number = phase * FLAG_PHASE_PACKETS + position
                if position == FLAG_TOS_CHANGE:
                    flow.tos ^= 0x20
                flow.payload_bytes = limit + flag_offset(number, index) - 40
                frame = flow.frame()
                cleared = frame[:UDP_CHECKSUM_AT] + bytes(2) + frame[UDP_CHECKSUM_AT + 2:]
                case.add(0, flow.carrier, 0, rng.choice((0, 0, 1)), frame if flag else cleared)
                twins.append(cleared if flag else frame)
        for frame in twins:
            case.add(0, FLAG_CARRIER_TWIN, 0, rng.choice((0, 0, 1)), frame)
    return case


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="dv/tests/cases", help="output folder")
    options = parser.parse_args()
    os.makedirs(options.out, exist_ok=True)
    gen_traffic.COMMAND = COMMAND
    gen_traffic_profiles.COMMAND = COMMAND
    for build in (ctx_ts_jumps, ctx_refresh_commit, ctx_decomp_length, ctx_decomp_flag):
        case = build()
        path = case.write(options.out)
        print(f"{path}: {len(case.lines)} frames")
        if hasattr(case, "expected"):
            print(f"{write_expected(case, options.out)}: {len(case.expected)} lines")
    return 0


if __name__ == "__main__":
    sys.exit(main())
