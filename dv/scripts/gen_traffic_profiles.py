#!/usr/bin/env python3
"""Write the profile, mode, window, refresh, CRC and length cases in dv/tests/cases/ from scapy.

The cases share the line format and the flow classes of gen_traffic.py. The LSB window case also
gets an expectation file with the packet type and format the compressor's width rule gives each
frame, from an implementation of the rule of its own. Run from the repository root:
python3 dv/scripts/gen_traffic_profiles.py
"""

import argparse
import copy
import os
import sys

from scapy.layers.inet import IP, UDP, ICMP, IPOption_NOP, IPOption_Router_Alert
from scapy.layers.inet6 import IPv6, IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, IPv6ExtHdrFragment
from scapy.layers.inet6 import IPv6ExtHdrDestOpt
from scapy.packet import Raw

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_traffic import (Case, KindFlow, RtpFlow, ipv4_address, ipv6_address, payload,  # noqa: E402
                         CARRIER_COMPRESS, CARRIER_REFRESH, CARRIER_REPAIR, MIN_FRAME, WINDOW_BYTES,
                         MAX_FRAME)

COMMAND = "python3 dv/scripts/gen_traffic_profiles.py"

# carriers the tests of these cases program
CARRIER_MODE_COMPRESS = 30
CARRIER_MODE_PASS = 31
CARRIER_MODE_DECOMPRESS = 32
CARRIER_LSB_NARROW = 33
CARRIER_LSB_WIDE = 34
CARRIER_CRC = 35

# destination port ranges the mode classifier entries select on
MODE_PORT_PASS = 0xA000
MODE_PORT_COMPRESS = 0xB000
MODE_PORT_UDP = 0x9000

IPV6_EXTENSIONS = (0, 43, 44, 50, 51, 60, 135, 139, 140, 253, 254)


def ipv6_extension_frame(rng, next_header, size):
    ip = IPv6(src=ipv6_address(rng), dst=ipv6_address(rng), fl=rng.randrange(1 << 20), hlim=64)
    udp = UDP(sport=rng.randrange(1024, 0x9000), dport=0x9000 + rng.randrange(0x1000))
    if next_header == 0:
        head = ip / IPv6ExtHdrHopByHop() / udp
    elif next_header == 43:
        head = ip / IPv6ExtHdrRouting() / udp
    elif next_header == 44:
        head = ip / IPv6ExtHdrFragment(m=1) / udp
    elif next_header == 60:
        head = ip / IPv6ExtHdrDestOpt() / udp
    else:
        ip.nh = next_header
        head = ip / Raw(bytes([17, 0]) + bytes(rng.randrange(256) for _ in range(14)))
    header = len(bytes(head))
    frame = bytes(head / payload(rng, size - header))
    assert len(frame) == size and frame[6] == next_header
    return frame


def ipv4_options_frame(rng, udp, size):
    options = rng.choice(([IPOption_Router_Alert()], [IPOption_NOP()] * 4,
                          [IPOption_NOP(), IPOption_Router_Alert()]))
    ip = IP(src=ipv4_address(rng), dst=ipv4_address(rng, 172), ttl=64, options=options)
    if udp:
        head = ip / UDP(sport=rng.randrange(1024, 0x9000), dport=0x9000 + rng.randrange(0x1000))
    else:
        head = ip / ICMP(type=8, id=rng.randrange(0x10000))
    header = len(bytes(head))
    frame = bytes(head / payload(rng, size - header))
    assert len(frame) == size and frame[0] & 0x0F > 5
    return frame


def ctx_profiles():
    case = Case("ctx_profiles", 31,
                "IP-only, UDP and UDP/RTP flows over IPv4 and IPv6 for the compressing carrier on "
                "both ports, flows that differ only in the IPv6 flow label, IPv4 frames with "
                "options and IPv6 frames with an extension header, interleaved")
    rng = case.rng
    flows = []
    for port in (0, 1):
        flows += [
            (port, KindFlow(rng, "ip", 4, CARRIER_COMPRESS, protocol=1 if port == 0 else 6)),
            (port, KindFlow(rng, "ip", 6, CARRIER_COMPRESS, protocol=58 if port == 0 else 6)),
            (port, KindFlow(rng, "udp", 4, CARRIER_COMPRESS, checksum=port == 0)),
            (port, KindFlow(rng, "udp", 6, CARRIER_COMPRESS, checksum=port == 1)),
            (port, KindFlow(rng, "rtp", 4, CARRIER_COMPRESS, checksum=port == 0, df=port == 1)),
            (port, KindFlow(rng, "rtp", 6, CARRIER_COMPRESS, checksum=port == 1)),
        ]
    # the same IPv6 flows under another flow label must take contexts of their own
    for position in (1, 5, 9):
        port, flow = flows[position]
        twin = copy.copy(flow)
        twin.flow_label = (flow.flow_label + 1 + rng.randrange(0xFFFF)) & 0xFFFFF
        flows.append((port, twin))
    changes = [rng.randrange(12, 24) for _ in flows]
    extras = [(rng.randrange(2), "v6", header) for header in IPV6_EXTENSIONS]
    extras += [(rng.randrange(2), "v4", udp) for udp in (True, False, True, False)]
    rng.shuffle(extras)
    packets = 36
    for number in range(packets):
        order = list(range(len(flows)))
        rng.shuffle(order)
        for index in order:
            port, flow = flows[index]
            if number == changes[index]:
                flow.tos ^= 0x20
            marker = 1 if number == 0 else 0
            if flow.kind == "rtp" and number > 8 and rng.random() < 0.05:
                flow.ts = (flow.ts + rng.randrange(5, 60) * flow.step) & 0xFFFFFFFF
                marker = 1
            shape = rng.choice(("exact", "exact", "exact", "padded", "long"))
            case.add(port, flow.carrier, port, rng.choice((0, 0, 1, 3)), flow.frame(shape, marker))
        if number % 2 == 1 and extras:
            port, what, value = extras.pop()
            size = rng.randrange(MIN_FRAME, WINDOW_BYTES + 40)
            frame = ipv6_extension_frame(rng, value, size) if what == "v6" else \
                ipv4_options_frame(rng, value, size)
            case.add(port, CARRIER_COMPRESS, port, 0, frame)
    assert not extras
    return case


def ctx_modes():
    case = Case("ctx_modes", 32,
                "IPv4/UDP/RTP flows on three carriers whose default modes are compress, pass and "
                "decompress, with destination ports the classifier sends to other modes, on both "
                "ports at once")
    rng = case.rng
    kinds = (
        (CARRIER_MODE_COMPRESS, None),
        (CARRIER_MODE_COMPRESS, MODE_PORT_PASS),
        (CARRIER_MODE_PASS, None),
        (CARRIER_MODE_PASS, MODE_PORT_UDP),
        (CARRIER_MODE_DECOMPRESS, MODE_PORT_COMPRESS),
        (CARRIER_MODE_DECOMPRESS, MODE_PORT_PASS),
        (CARRIER_MODE_DECOMPRESS, None),
    )
    flows = []
    for port in (0, 1):
        for carrier, base in kinds:
            dport = None if base is None else base + 2 * rng.randrange(0x800)
            flows.append((port, RtpFlow(rng, carrier, rng.choice((0, 8, 18)), rng.randrange(24, 60),
                                        160, dport=dport, checksum=rng.random() < 0.5)))
    for _ in range(30):
        rng.shuffle(flows)
        for port, flow in flows:
            case.add(port, flow.carrier, 0, rng.choice((0, 0, 2)), flow.frame())
    return case


# LSB window formats: index, k_sn, k_ts; every compressed format carries the marker and every
# one that carries the timestamp carries the IP ID too
LSB_FORMATS = {2: (2, 0), 3: (3, 0), 4: (4, 0), 5: (5, 0), 6: (6, 0), 7: (7, 0), 8: (8, 0),
               9: (10, 0), 10: (12, 0), 11: (16, 0), 12: (16, 4), 13: (16, 8), 14: (16, 16),
               15: (16, 32)}
LSB_STRIDE = 160
# loss window, smallest k_sn, smallest k_ts, format mask
LSB_PROFILES = {
    CARRIER_LSB_NARROW: (1, 2, 4, [f for f in LSB_FORMATS if f != 14]),
    CARRIER_LSB_WIDE: (3, 3, 8, list(LSB_FORMATS)),
}


class WidthRule:
    """The compressor's packet type and width choice for one regular UDP/RTP flow with no
    dynamic change, as the interface specification states them. SN is judged over 16 bits and
    TS_scaled over 32."""

    BITS = {"sn": 16, "ts": 32}

    def __init__(self, window, min_sn, min_ts, mask):
        self.window, self.min_sn, self.min_ts, self.mask = window, min_sn, min_ts, mask
        self.count = None

    @staticmethod
    def above(b, a, bits):
        return (b - a) % (1 << bits) < 1 << (bits - 1)

    @staticmethod
    def fits(k, p, value, low, high, bits):
        a = (value - high + p) % (1 << bits)
        b = (value - low + p) % (1 << bits)
        return a <= b <= (1 << k) - 1

    def blocks(self, field):
        bits = self.BITS[field]
        current, previous = self.current[field], self.previous[field]
        spans = [previous] + ([current] if self.count else [])
        low = spans[0][0]
        high = spans[0][1]
        for span in spans[1:]:
            if self.above(low, span[0], bits):
                low = span[0]
            if self.above(span[1], high, bits):
                high = span[1]
        return low, high

    def join(self, field, value):
        bits = self.BITS[field]
        if self.count == 0:
            self.current[field] = [value, value]
        else:
            low, high = self.current[field]
            if self.above(low, value, bits):
                low = value
            if self.above(value, high, bits):
                high = value
            self.current[field] = [low, high]

    def packet(self, sn, scaled, ip_id):
        offsets = ((scaled - sn) & 0xFFFF, (ip_id - sn) & 0xFFFF)
        scaled &= 0xFFFFFFFF
        if self.count is None:
            self.current = {"sn": [sn, sn], "ts": [scaled, scaled]}
            self.previous = {"sn": [sn, sn], "ts": [scaled, scaled]}
            self.count = 0
            self.update_repeat = self.window
            self.offset_repeat = 0
            self.offsets = offsets
            self.full = False
        dts_same = offsets[0] == self.offsets[0]
        if offsets != self.offsets:
            self.offset_repeat = self.window
        result = None
        if not self.full:
            result = ("ir", None)
        else:
            for index in sorted(self.mask):
                k_sn, k_ts = LSB_FORMATS[index]
                if k_sn < self.min_sn or (0 < k_ts < 32 and k_ts < self.min_ts):
                    continue
                if self.offset_repeat and not k_ts:
                    continue
                low, high = self.blocks("sn")
                if k_sn != 16 and not self.fits(k_sn, -1, sn, low, high, 16):
                    continue
                low, high = self.blocks("ts")
                if k_ts and k_ts != 32 and not self.fits(k_ts, 0, scaled, low, high, 32):
                    continue
                # an implied TS_scaled is rebuilt from SN + DTS in 16 bits around the reference
                if not k_ts and not (dts_same and self.fits(16, 0x8000, scaled, low, high, 32)):
                    continue
                result = ("compressed", index)
                break
            if result is None:
                result = ("ir_dyn", None)
        carries = result[0] != "compressed" or LSB_FORMATS[result[1]][1] != 0
        self.join("sn", sn)
        self.join("ts", scaled)
        self.count += 1
        if self.count == self.window:
            self.previous = {field: list(span) for field, span in self.current.items()}
            self.count = 0
        self.offsets = offsets
        if result[0] != "compressed" and self.update_repeat:
            self.update_repeat -= 1
            if self.update_repeat == 0:
                self.full = True
        if carries and self.offset_repeat:
            self.offset_repeat -= 1
        return result


def ctx_lsb_widths():
    case = Case("ctx_lsb_widths", 33,
                "one IPv4/UDP/RTP flow for each LSB window profile whose sequence number jumps "
                "and whose timestamp runs on in silences by amounts that need every width the "
                "formats offer; the expected packet type and format are in ctx_lsb_widths_expect.txt")
    rng = case.rng
    expected = []
    used = {}
    jumps = (3, 4, 5, 8, 9, 16, 17, 32, 33, 64, 65, 100, 128, 129, 256, 257, 700, 1024, 1025, 3000,
             4096, 4097, 30000)
    silences = (2, 3, 14, 15, 16, 100, 254, 255, 256, 5000, 40000, 70000)
    flows = []
    for carrier, (window, min_sn, min_ts, mask) in LSB_PROFILES.items():
        flow = RtpFlow(rng, carrier, 0, 24, LSB_STRIDE)
        flow.ts -= flow.ts % LSB_STRIDE
        steps = [("skip", jump) for jump in jumps] + [("silence", count) for count in silences]
        rng.shuffle(steps)
        flows.append((flow, WidthRule(window, min_sn, min_ts, mask), steps))
    # each flow: a few regular packets, then each step followed by regular packets
    schedule = []
    for flow, rule, steps in flows:
        plan = [None] * 6
        for step in steps:
            plan += [step] + [None] * (2 * rule.window + 1)
        schedule.append(plan)
    for number in range(max(len(plan) for plan in schedule)):
        for (flow, rule, _), plan in zip(flows, schedule):
            if number >= len(plan):
                continue
            step = plan[number]
            if step and step[0] == "skip":
                flow.skip(step[1])
            elif step:
                flow.silence(step[1])
            outcome = rule.packet(flow.seq, flow.ts // LSB_STRIDE, flow.ip_id)
            used.setdefault(flow.carrier, set()).add(outcome)
            expected.append(outcome)
            case.add(0, flow.carrier, 0, rng.choice((0, 1)), flow.frame())
    for carrier, (window, min_sn, min_ts, mask) in LSB_PROFILES.items():
        for index in mask:
            k_sn, k_ts = LSB_FORMATS[index]
            if k_sn < min_sn or (0 < k_ts < 32 and k_ts < min_ts):
                assert ("compressed", index) not in used[carrier]
            else:
                assert ("compressed", index) in used[carrier], (carrier, index)
    case.expected = expected
    return case


def ctx_ts_wide_jump():
    case = Case("ctx_ts_wide_jump", 39,
                "one IPv4/UDP/RTP flow on the LSB window carrier with a loss window of 3 whose "
                "timestamp runs on by 70,000 strides in one silence")
    rng = case.rng
    flow = RtpFlow(rng, CARRIER_LSB_WIDE, 0, 24, LSB_STRIDE)
    for number in range(24):
        if number == 10:
            flow.silence(70000)
        case.add(0, flow.carrier, 0, 0, flow.frame())
    return case


def ctx_refresh_time():
    case = Case("ctx_refresh_time", 34,
                "three regular IPv4/UDP/RTP flows on the refreshing carrier, one packet of each "
                "flow a line, in rounds; the test moves the time of day between rounds")
    rng = case.rng
    flows = [RtpFlow(rng, CARRIER_REFRESH, 0, 24, 160),
             RtpFlow(rng, CARRIER_REFRESH, 18, 20, 160, pad_to=MIN_FRAME),
             RtpFlow(rng, CARRIER_REFRESH, 8, 160, 160)]
    for _ in range(16):
        for flow in flows:
            case.add(0, flow.carrier, 0, 0, flow.frame())
    return case


def ctx_crc_widths():
    case = Case("ctx_crc_widths", 35,
                "IP-only, UDP and UDP/RTP flows over IPv4 and IPv6 for the compressing carrier, "
                "exact, padded and long frames, one TOS change per flow")
    rng = case.rng
    flows = [
        KindFlow(rng, "ip", 4, CARRIER_COMPRESS, protocol=1),
        KindFlow(rng, "ip", 6, CARRIER_COMPRESS, protocol=58),
        KindFlow(rng, "udp", 4, CARRIER_COMPRESS),
        KindFlow(rng, "udp", 6, CARRIER_COMPRESS, checksum=False),
        KindFlow(rng, "rtp", 4, CARRIER_COMPRESS),
        KindFlow(rng, "rtp", 6, CARRIER_COMPRESS),
        KindFlow(rng, "rtp", 4, CARRIER_COMPRESS, checksum=False, df=True),
    ]
    changes = [rng.randrange(12, 24) for _ in flows]
    for number in range(32):
        order = list(range(len(flows)))
        rng.shuffle(order)
        for index in order:
            flow = flows[index]
            if number == changes[index]:
                flow.tos ^= 0x20
            shape = rng.choice(("exact", "exact", "exact", "padded", "long"))
            case.add(0, flow.carrier, 0, rng.choice((0, 0, 1)), flow.frame(shape, 0))
    return case


def ctx_crc_commit():
    case = Case("ctx_crc_commit", 36,
                "regular IPv4/UDP/RTP voice flows and one UDP flow over IPv6 for the compressing "
                "carrier, interleaved, long enough to span a commit")
    rng = case.rng
    flows = [RtpFlow(rng, CARRIER_COMPRESS, 0, 24, 160),
             RtpFlow(rng, CARRIER_COMPRESS, 18, 20, 160, pad_to=MIN_FRAME, checksum=False),
             RtpFlow(rng, CARRIER_COMPRESS, 8, 160, 160),
             RtpFlow(rng, CARRIER_COMPRESS, 97, 32, 160, df=True)]
    for number in range(70):
        for flow in rng.sample(flows, len(flows)):
            marker = 0
            if number > 20 and rng.random() < 0.04:
                flow.silence(rng.randrange(3, 30))
                marker = 1
            case.add(0, flow.carrier, 0, rng.choice((0, 0, 1)), flow.frame(marker))
    return case


def ctx_offset_change():
    case = Case("ctx_offset_change", 37,
                "three voice flows on the repairing carrier: the IP ID offset of one moves at "
                "packet 14, the timestamp offset of another moves in a silence without a marker "
                "at packet 14, the third stays regular")
    rng = case.rng
    moving_id = RtpFlow(rng, CARRIER_REPAIR, 0, 24, 160)
    moving_ts = RtpFlow(rng, CARRIER_REPAIR, 18, 24, 160)
    steady = RtpFlow(rng, CARRIER_REPAIR, 8, 24, 160)
    for number in range(44):
        if number == 14:
            moving_id.ip_id = (moving_id.ip_id + 0x0230) & 0xFFFF
            moving_ts.silence(7)
        for flow in (moving_id, moving_ts, steady):
            case.add(0, flow.carrier, 0, 0, flow.frame())
    return case


def ctx_length_formats():
    case = Case("ctx_length_formats", 38,
                "IPv4 and IPv6 UDP/RTP flows for the compressing carrier at every size from 150 to "
                "260 bytes, sizes up to 1518 bytes and padded short frames, with gaps")
    rng = case.rng
    sized = [RtpFlow(rng, CARRIER_COMPRESS, 0, 24, 160),
             RtpFlow(rng, CARRIER_COMPRESS, 8, 24, 160, checksum=False)]
    shaped = [KindFlow(rng, "rtp", 6, CARRIER_COMPRESS), KindFlow(rng, "udp", 4, CARRIER_COMPRESS)]
    sizes = list(range(150, 261)) + list(range(64, 150, 9)) + list(range(261, MAX_FRAME + 1, 23))
    sizes += [MAX_FRAME, MAX_FRAME - 1] + ["padded"] * 30
    rng.shuffle(sizes)
    header = 40
    for number, size in enumerate(sizes):
        flow = sized[number % len(sized)]
        if size == "padded":
            flow.payload_bytes = rng.randrange(0, MIN_FRAME - header)
            flow.pad_to = MIN_FRAME
        else:
            flow.payload_bytes = size - header
            flow.pad_to = 0
        case.add(0, flow.carrier, 0, rng.choice((0, 0, 1, 4)), flow.frame())
        if number % 3 == 2:
            flow = shaped[(number // 3) % len(shaped)]
            shape = rng.choice(("exact", "padded", "long"))
            case.add(0, flow.carrier, 0, rng.choice((0, 0, 1, 4)), flow.frame(shape))
    return case


def write_expected(case, folder):
    path = os.path.join(folder, case.name + "_expect.txt")
    with open(path, "w", encoding="ascii") as out:
        out.write(f"# generated by {COMMAND} (seed {case.seed}); do not edit\n")
        out.write(f"# packet type and compressed format each frame of {case.name} is expected to "
                  "take, from the width rule of the interface specification\n")
        for index, (kind, format_index) in enumerate(case.expected):
            out.write(f"{index} {kind} {-1 if format_index is None else format_index}\n")
    return path


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="dv/tests/cases", help="output folder")
    options = parser.parse_args()
    os.makedirs(options.out, exist_ok=True)
    for build in (ctx_profiles, ctx_modes, ctx_lsb_widths, ctx_refresh_time, ctx_crc_widths,
                  ctx_crc_commit, ctx_offset_change, ctx_length_formats, ctx_ts_wide_jump):
        case = build()
        path = case.write(options.out)
        print(f"{path}: {len(case.lines)} frames")
        if hasattr(case, "expected"):
            print(f"{write_expected(case, options.out)}: {len(case.expected)} lines")
    return 0


if __name__ == "__main__":
    sys.exit(main())
