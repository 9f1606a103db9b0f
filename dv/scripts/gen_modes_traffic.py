#!/usr/bin/env python3
"""Write the case of the bidirectional mode tests in dv/tests/cases/ from scapy.

modes_flows holds one compressed flow of every profile of the mixed-mode programme on each port,
long enough for loss bursts of 200 packets. Every flow has a TOS or traffic class change, the
UDP-RTP flows have timestamp jumps and the IPv4 flows with a stepping IP ID have IP ID jumps, so
each flow has dynamic and offset changes to lose. Run from the repository root:
python3 dv/scripts/gen_modes_traffic.py
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_traffic  # noqa: E402
from gen_traffic import Case, KindFlow, CARRIER_COMPRESS  # noqa: E402
from gen_mode_traffic import CARRIER_COMPRESS_DEFAULT, CARRIER_DECOMPRESS_DEFAULT  # noqa: E402

gen_traffic.COMMAND = "python3 dv/scripts/gen_modes_traffic.py"

PACKETS = 360


def modes_flows():
    case = Case("modes_flows", 51,
                f"{PACKETS} packets of one compressed flow of every profile on each port for the "
                "mixed-mode programme, with a TOS or traffic class change, timestamp jumps and IP "
                "ID jumps")
    rng = case.rng
    flows = []
    for port in (0, 1):
        flows += [
            KindFlow(rng, "rtp", 4, CARRIER_COMPRESS),
            KindFlow(rng, "rtp", 6, CARRIER_COMPRESS, checksum=False),
            KindFlow(rng, "udp", 4, CARRIER_COMPRESS, ip_id="random"),
            KindFlow(rng, "udp", 6, CARRIER_COMPRESS),
            KindFlow(rng, "ip", 4, CARRIER_COMPRESS_DEFAULT, protocol=1),
            KindFlow(rng, "ip", 6, CARRIER_COMPRESS_DEFAULT, protocol=6),
            KindFlow(rng, "udp", 4, CARRIER_DECOMPRESS_DEFAULT, checksum=port == 0),
        ]
    ports = [0] * 7 + [1] * 7
    changes = [rng.randrange(40, PACKETS - 40) for _ in flows]
    jumps = [sorted(rng.sample(range(30, PACKETS - 20), 3)) for _ in flows]
    for number in range(PACKETS):
        order = list(range(len(flows)))
        rng.shuffle(order)
        for index in order:
            flow = flows[index]
            if number == changes[index]:
                flow.tos ^= 0x20
            marker = 1 if number == 0 else 0
            if number in jumps[index]:
                if flow.kind == "rtp":
                    flow.ts = (flow.ts + rng.randrange(5, 60) * flow.step) & 0xFFFFFFFF
                    marker = 1
                elif flow.version == 4 and flow.ip_id_mode == "step":
                    flow.ip_id = (flow.ip_id + rng.randrange(2, 0x8000)) & 0xFFFF
            shape = rng.choice(("exact",) * 6 + ("padded", "long"))
            port = ports[index]
            case.add(port, flow.carrier, port, rng.choice((0, 0, 1, 3)), flow.frame(shape, marker))
    return case


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="dv/tests/cases", help="output folder")
    options = parser.parse_args()
    os.makedirs(options.out, exist_ok=True)
    case = modes_flows()
    path = case.write(options.out)
    print(f"{path}: {len(case.lines)} frames")
    return 0


if __name__ == "__main__":
    sys.exit(main())
