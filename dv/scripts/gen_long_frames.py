#!/usr/bin/env python3
"""Write the long frame case in dv/tests/cases/: frames whose compressed or decompressed egress
passes 16,383 bytes, and frames whose length contradicts their IP header.

Port 0 lines are sent as they are on the compressing carriers, each a new flow, so each leaves as
an IR 16 bytes longer. Port 1 lines are one UDP-RTP/IPv4 flow that the testbench compresses with
a second model instance and sends to the decompressing carrier. A frame longer than its IP packet
carries zero bytes behind it. Run from the repository root: python3 dv/scripts/gen_long_frames.py
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_traffic import CARRIER_COMPRESS, CARRIER_EDGE, Case, KindFlow, payload  # noqa: E402
import gen_traffic  # noqa: E402

COMMAND = "python3 dv/scripts/gen_long_frames.py"

LONGEST_FRAME = 16383
IR_PREFIX = 16

# the far end's compressed header of this flow is 11 bytes against 40 of IP, UDP and RTP
DECOMPRESS_GROWTH = 29
SETUP_PACKETS = 16
SETUP_BYTES = 200


class SizedFlow(KindFlow):
    """A KindFlow frame of an IP packet of inner bytes in a frame of size bytes."""

    def sized(self, inner, size, marker=0):
        head = self.headers(marker)
        header = len(bytes(head))
        frame = bytes(head / payload(self.rng, inner - header)) + bytes(size - inner)
        assert len(frame) == size, (len(frame), size)
        self.seq = (self.seq + 1) & 0xFFFF
        self.ts = (self.ts + self.step) & 0xFFFFFFFF
        self.ip_id = (self.ip_id + 1) & 0xFFFF
        self.sent += 1
        return frame


def long_frames():
    case = Case("long_frames", 33,
                "new IP-only, UDP and UDP-RTP flows over IPv4 and IPv6 whose IRs end one byte "
                "before and after 16,384 bytes, a UDP/IPv4 frame of 16,383 bytes, and a UDP-RTP/"
                "IPv4 flow rebuilt to 16,383, 16,384, 16,411 and 16,412 bytes, then frames of "
                "both sides with one or two bytes behind their IP packet")
    rng = case.rng

    # compressing side, lengths that agree
    edge = LONGEST_FRAME + 1 - IR_PREFIX
    for kind, carrier in (("ip", CARRIER_EDGE), ("udp", CARRIER_COMPRESS),
                          ("rtp", CARRIER_COMPRESS)):
        for version in (4, 6):
            for size in (edge - 1, edge):
                flow = SizedFlow(rng, kind, version, carrier)
                case.add(0, carrier, 0, 0, flow.sized(size, size))
    flow = SizedFlow(rng, "udp", 4, CARRIER_COMPRESS)
    case.add(0, CARRIER_COMPRESS, 0, 0, flow.sized(LONGEST_FRAME, LONGEST_FRAME))

    # decompressing side: IRs and IR-DYNs of a short size, then the long frames
    far = SizedFlow(rng, "rtp", 4, CARRIER_COMPRESS)
    for number in range(SETUP_PACKETS):
        case.add(1, CARRIER_COMPRESS, 0, 0, far.sized(SETUP_BYTES, SETUP_BYTES, int(number == 0)))
    for size in (LONGEST_FRAME, LONGEST_FRAME + 1, LONGEST_FRAME + DECOMPRESS_GROWTH - 1,
                 LONGEST_FRAME + DECOMPRESS_GROWTH):
        case.add(1, CARRIER_COMPRESS, 0, 0, far.sized(size, size))

    # lengths that contradict the IP header, past 16,383 bytes on egress and below
    flow = SizedFlow(rng, "udp", 4, CARRIER_COMPRESS)
    case.add(0, CARRIER_COMPRESS, 0, 0, flow.sized(edge, edge + 2))
    flow = SizedFlow(rng, "udp", 4, CARRIER_COMPRESS)
    case.add(0, CARRIER_COMPRESS, 0, 0, flow.sized(998, 1000))
    longest = LONGEST_FRAME + DECOMPRESS_GROWTH
    case.add(1, CARRIER_COMPRESS, 0, 0, far.sized(longest - 1, longest))
    case.add(1, CARRIER_COMPRESS, 0, 0, far.sized(1000, 1001))
    return case


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="dv/tests/cases", help="output folder")
    options = parser.parse_args()
    os.makedirs(options.out, exist_ok=True)
    gen_traffic.COMMAND = COMMAND
    case = long_frames()
    path = case.write(options.out)
    print(f"{path}: {len(case.lines)} frames")
    return 0


if __name__ == "__main__":
    sys.exit(main())
