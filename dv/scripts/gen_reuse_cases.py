#!/usr/bin/env python3
"""Write the context reuse and timeout cases of the top-level testbench in dv/tests/cases/.

The frames are built with scapy through the flow classes of gen_traffic.py, on fixed seeds, in
the same file format. Run from the repository root: python3 dv/scripts/gen_reuse_cases.py
"""

import argparse
import os
import sys
import zlib

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_traffic  # noqa: E402
from gen_traffic import (  # noqa: E402
    CARRIER_COMPRESS, CARRIER_EDGE, CARRIER_REFRESH, CARRIER_REPAIR, MIN_FRAME, PROFILE_VOICE, Case, RtpFlow, fill_bucket, key_image)
from way_hash_vectors import way_hash  # noqa: E402

COMMAND = "python3 dv/scripts/gen_reuse_cases.py"
gen_traffic.COMMAND = COMMAND

BUCKETS = 4096

# profile of CARRIER_REFRESH in the context programme
PROFILE_REFRESH = 4

WAYS = 4
STASH_FLAG = 1 << 14

# profiles of the context programme that the timeout tests give short timeouts
PROFILE_EDGE = 3
PROFILE_REPAIR = 5


def way_buckets(flow, profile):
    """Bucket of each way: the way's CRC-32 over the hash image alone."""
    image = key_image(flow, profile)
    return [way_hash(way, image) % BUCKETS for way in range(WAYS)]


def bucket_seeded(flow, profile):
    """Way 0 bucket as the crc32 of the way number followed by the hash image."""
    return zlib.crc32(bytes([0]) + key_image(flow, profile)) % BUCKETS


def bucket_plain(flow, profile):
    """Way 0 bucket as the crc32 of the hash image alone."""
    return zlib.crc32(key_image(flow, profile)) % BUCKETS


def colliding(rng, carrier, profile, target, bucket):
    while True:
        flow = RtpFlow(rng, carrier, 0, 24, 160)
        if bucket(flow, profile) == bucket(target, profile):
            return flow


def restarted(rng, flow):
    """The same key with a new sequence number, timestamp and IP ID, as a restarted source."""
    again = RtpFlow(rng, flow.carrier, flow.payload_type, flow.payload_bytes, flow.step)
    again.src, again.dst, again.sport, again.dport, again.ssrc = (
        flow.src, flow.dst, flow.sport, flow.dport, flow.ssrc)
    return again


def send(case, flow, count, gap=0):
    for number in range(count):
        case.add(0, flow.carrier, 0, gap, flow.frame(1 if number == 0 else 0))


def reuse_cases():
    """Flow A, then A restarted under the same key, then two flows whose way 0 bucket equals A's,
    one under each of the two way hashes the specification has used (the test takes the one its
    model's hash places in A's bucket)."""
    first = Case("reuse_first", 41, "voice flow A on the compressing carrier, 20 packets")
    flow = RtpFlow(first.rng, CARRIER_COMPRESS, 0, 24, 160)
    send(first, flow, 20)

    again = Case("reuse_restart", 42, "flow A restarted under its key with new sequence fields")
    send(again, restarted(again.rng, flow), 20)

    collide = Case("reuse_collide", 43,
                   "two flows with A's way 0 bucket, the first under crc32 of the way byte and "
                   "the image, the second under crc32 of the image alone, 20 packets each")
    for bucket in (bucket_seeded, bucket_plain):
        send(collide, colliding(collide.rng, CARRIER_COMPRESS, PROFILE_VOICE, flow, bucket), 20)
    return [first, again, collide]


def cid_reuse_case():
    """Two flows on the refreshing carrier, interleaved. With a refresh every 7 packets each flow
    sends an IR at every seventh packet, and the test feeds the far end one IR and the compressed
    packets behind it, alternating the flows under one CID."""
    case = Case("cid_reuse", 44, "two voice flows on the refreshing carrier, 120 packets each, "
                "interleaved")
    flows = [RtpFlow(case.rng, CARRIER_REFRESH, 0, 24, 160),
             RtpFlow(case.rng, CARRIER_REFRESH, 8, 20, 160, pad_to=MIN_FRAME)]
    for number in range(120):
        for flow in flows:
            case.add(0, flow.carrier, 0, 0, flow.frame(1 if number == 0 else 0))
    return case


def back_to_back_case():
    """One flow on the repairing carrier whose IP ID offset moves away and back twice. The test
    feeds the far end from it out of order."""
    case = Case("back_to_back", 45, "one voice flow on the repairing carrier, 600 packets, its IP "
                "ID offset away from packet 545 to 554 and from 570 to 579")
    flow = RtpFlow(case.rng, CARRIER_REPAIR, 0, 24, 160)
    for number in range(600):
        if number in (545, 570):
            flow.ip_id = (flow.ip_id + 0x0100) & 0xFFFF
        if number in (555, 580):
            flow.ip_id = (flow.ip_id - 0x0100) & 0xFFFF
        case.add(0, flow.carrier, 0, 0, flow.frame(1 if number == 0 else 0))
    return case


class Table:
    """Learning as the interface specification states it, under the four way hashes."""

    def __init__(self):
        self.taken = set()
        self.stash = 0

    def learn(self, flow, profile):
        for way, bucket in enumerate(way_buckets(flow, profile)):
            if (way, bucket) not in self.taken:
                self.taken.add((way, bucket))
                return way * BUCKETS + bucket
        self.stash += 1
        return STASH_FLAG | (self.stash - 1)


def stash_case():
    """Voice flows on the compressing carrier fill every way location of four flows of the edge
    carrier, which therefore learn stash entries 0 to 3. The last of them is sent again later,
    after the others have timed out."""
    case = Case("stash_timeout", 46, "blocking flows on the compressing carrier, then four flows "
                "of the edge carrier that learn stash entries 0 to 3; the expected context of "
                "each frame, under the four way hashes, is in stash_timeout_expect.txt")
    rng = case.rng
    table = Table()
    expected = []

    def send_one(flow, profile):
        expected.append(table.learn(flow, profile))
        case.add(0, flow.carrier, 0, 0, flow.frame())

    def fill(way, bucket):
        fill_bucket(way, bucket, lambda w, b: (w, b) in table.taken,
                    lambda: RtpFlow(rng, CARRIER_COMPRESS, 0, 24, 160),
                    lambda flow: way_buckets(flow, PROFILE_VOICE),
                    lambda flow: send_one(flow, PROFILE_VOICE))

    for _ in range(4):
        flow = RtpFlow(rng, CARRIER_EDGE, 0, 24, 160)
        for way, bucket in enumerate(way_buckets(flow, PROFILE_EDGE)):
            fill(way, bucket)
        send_one(flow, PROFILE_EDGE)
        # two more packets of each stash flow for the test to send later
        case.add(0, flow.carrier, 0, 0, flow.frame())
        case.add(0, flow.carrier, 0, 0, flow.frame())
        expected += [expected[-1], expected[-1]]
    case.expected = expected
    return case


def two_timeouts_case():
    """A flow of the edge carrier and a flow of the repairing carrier that share their way 0
    bucket under the four way hashes, so the second takes way 1, and a third flow of the edge
    carrier in the same way 0 bucket. Each has four packets."""
    case = Case("two_timeouts", 47, "three voice flows with one way 0 bucket: edge, repairing, "
                "edge, four packets each")
    rng = case.rng
    first = RtpFlow(rng, CARRIER_EDGE, 0, 24, 160)
    target = way_buckets(first, PROFILE_EDGE)[0]
    flows = [first]
    for carrier, profile in ((CARRIER_REPAIR, PROFILE_REPAIR), (CARRIER_EDGE, PROFILE_EDGE)):
        while True:
            flow = RtpFlow(rng, carrier, 0, 24, 160)
            if way_buckets(flow, profile)[0] == target:
                flows.append(flow)
                break
    for flow in flows:
        for _ in range(4):
            case.add(0, flow.carrier, 0, 0, flow.frame())
    return case


def race_case():
    """Voice flows of the edge carrier, three packets each, grouped by flow."""
    case = Case("timeout_race", 48, "64 voice flows of the edge carrier, three packets each, "
                "grouped by flow")
    for _ in range(64):
        flow = RtpFlow(case.rng, CARRIER_EDGE, 0, 24, 160)
        for _ in range(3):
            case.add(0, flow.carrier, 0, 0, flow.frame())
    return case


def bounds_case():
    """Voice flows of the edge, refreshing and repairing carriers, four packets each, grouped by
    flow: four flows per carrier."""
    case = Case("timeout_bounds", 49, "four voice flows each of the edge, refreshing and "
                "repairing carriers, four packets each, grouped by flow")
    for carrier in (CARRIER_EDGE, CARRIER_REFRESH, CARRIER_REPAIR):
        for _ in range(4):
            flow = RtpFlow(case.rng, carrier, 0, 24, 160)
            for _ in range(4):
                case.add(0, flow.carrier, 0, 0, flow.frame())
    return case


# the flows that time out together, and the span of way 0 buckets they share
QUEUE_FLOWS = 16
QUEUE_SPAN = 32
QUEUE_LIVE_PACKETS = 64


def queue_case():
    """Voice flows of the edge carrier with distinct way 0 buckets inside 32 consecutive
    positions, one packet each, so they time out within 32 cycles of one pass. Then a flow of the
    compressing carrier whose way 0 bucket lies half a table away, which carries the traffic
    around the timeouts."""
    case = Case("timeout_queue", 50, f"{QUEUE_FLOWS} voice flows of the edge carrier with distinct "
                f"way 0 buckets in {QUEUE_SPAN} consecutive positions, one packet each, then "
                f"{QUEUE_LIVE_PACKETS} packets of a voice flow of the compressing carrier half a "
                "table away; the expected context of each frame is in timeout_queue_expect.txt")
    rng = case.rng
    first = RtpFlow(rng, CARRIER_EDGE, 0, 24, 160)
    base = min(way_buckets(first, PROFILE_EDGE)[0], BUCKETS - QUEUE_SPAN)
    flows = {}
    flow = first
    while len(flows) < QUEUE_FLOWS:
        bucket = way_buckets(flow, PROFILE_EDGE)[0]
        if base <= bucket < base + QUEUE_SPAN and bucket not in flows:
            flows[bucket] = flow
        flow = RtpFlow(rng, CARRIER_EDGE, 0, 24, 160)
    expected = []
    for bucket in sorted(flows):
        case.add(0, CARRIER_EDGE, 0, 0, flows[bucket].frame(1))
        expected.append(bucket)
    while True:
        live = RtpFlow(rng, CARRIER_COMPRESS, 0, 24, 160)
        bucket = way_buckets(live, PROFILE_VOICE)[0]
        if abs(bucket - base) >= BUCKETS // 4:
            break
    for number in range(QUEUE_LIVE_PACKETS):
        case.add(0, live.carrier, 0, 0, live.frame(1 if number == 0 else 0))
        expected.append(bucket)
    case.expected = expected
    return case


def write_expected(case, folder):
    path = os.path.join(folder, case.name + "_expect.txt")
    with open(path, "w", encoding="ascii") as out:
        out.write(f"# generated by {COMMAND} (seed {case.seed}); do not edit\n")
        out.write(f"# context id each frame of {case.name} is expected to use, from the four way "
                  "hashes and the learning rules of the interface specification\n")
        for index, ctx_id in enumerate(case.expected):
            out.write(f"{index} {ctx_id}\n")
    return path


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="dv/tests/cases", help="output folder")
    options = parser.parse_args()
    os.makedirs(options.out, exist_ok=True)
    assert way_hash(0, b"123456789") == zlib.crc32(b"123456789")
    for case in reuse_cases() + [cid_reuse_case(), back_to_back_case(), stash_case(),
                                 two_timeouts_case(), race_case(), bounds_case(), queue_case()]:
        path = case.write(options.out)
        print(f"{path}: {len(case.lines)} frames")
        if hasattr(case, "expected"):
            print(f"{write_expected(case, options.out)}: {len(case.expected)} lines")
    return 0


if __name__ == "__main__":
    sys.exit(main())
