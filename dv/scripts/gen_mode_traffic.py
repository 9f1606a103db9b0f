#!/usr/bin/env python3
"""Write the throughput flow templates and the mixed-mode case in dv/tests/cases/ from scapy.

perf_flows holds one 1,518-byte frame per port and flow kind. The throughput test cuts each to
the size of a sweep point and moves its sequence fields, lengths and checksums packet by packet.
mixed_modes holds interleaved flows of every profile on both ports for the carriers of the
mixed-mode programme. Run from the repository root: python3 dv/scripts/gen_mode_traffic.py
"""

import argparse
import os
import sys

from scapy.layers.inet import IP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.rtp import RTP
from scapy.packet import Raw

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_traffic  # noqa: E402
from gen_traffic import (Case, KindFlow, MAX_FRAME, UDP_PORT_BASE, CARRIER_COMPRESS,  # noqa: E402
                         CARRIER_PASS_PORT0, ipv4_address, ipv6_address)

# the case files name the script that wrote them
gen_traffic.COMMAND = "python3 dv/scripts/gen_mode_traffic.py"

# carriers of the mixed-mode programme besides the compressing carrier 20
CARRIER_COMPRESS_DEFAULT = 27
CARRIER_DECOMPRESS_DEFAULT = 26
# UDP to destination ports 0xA000 to 0xAFFF on carrier 20 is passed by its classifier entry
PASS_PORT_BASE = 0xA000

# kinds of the throughput templates, in the order the testbench expects them
PERF_KINDS = (("rtp", 4), ("rtp", 6), ("udp", 4), ("udp", 6), ("ip", 4), ("ip", 6))
CARRIER_IP_ONLY_ALL = 22


def template(rng, kind, version, checksum):
    """A 1,518-byte IP/UDP frame whose UDP payload does not look like RTP unless it is RTP."""
    src = ipv4_address(rng) if version == 4 else ipv6_address(rng)
    dst = ipv4_address(rng, 172) if version == 4 else ipv6_address(rng)
    if version == 4:
        ip = IP(src=src, dst=dst, id=rng.randrange(0x10000), ttl=64, tos=0xb8)
    else:
        ip = IPv6(src=src, dst=dst, tc=0xb8, fl=rng.randrange(1, 1 << 20), hlim=64)
    dport = UDP_PORT_BASE + rng.randrange(0x1000) if kind == "udp" else 2 * rng.randrange(2048, 0x4800)
    udp = UDP(sport=rng.randrange(1024, 0x9000), dport=dport)
    if not checksum:
        udp.chksum = 0
    head = ip / udp
    if kind == "rtp":
        head = head / RTP(version=2, payload_type=rng.choice((0, 8, 18)),
                          sequence=rng.randrange(0x10000), timestamp=rng.randrange(1 << 32),
                          sourcesync=rng.randrange(1 << 32))
    rest = MAX_FRAME - len(bytes(head))
    data = bytes([rng.randrange(0x80)]) + bytes(rng.randrange(256) for _ in range(rest - 1))
    frame = bytes(head / Raw(data))
    assert len(frame) == MAX_FRAME
    return frame


def perf_flows():
    case = Case("perf_flows", 41,
                "one 1518-byte template per port and flow kind for the throughput sweep: UDP-RTP, "
                "UDP and IP-only over IPv4 and IPv6; the IPv4 UDP templates of port 1 carry no "
                "UDP checksum")
    rng = case.rng
    for port in (0, 1):
        for kind, version in PERF_KINDS:
            carrier = CARRIER_IP_ONLY_ALL if kind == "ip" else CARRIER_COMPRESS
            checksum = not (port == 1 and version == 4)
            case.add(port, carrier, port, 0, template(rng, kind, version, checksum))
    return case


def mixed_modes():
    case = Case("mixed_modes", 42,
                "flows of every profile on both ports at once for the mixed-mode programme: "
                "UDP-RTP and UDP on carrier 20, IP-only on carrier 27 by its own mode, IPv4 UDP compressed by "
                "its classifier entry on the decompressing carrier 26, flows passed by a "
                "classifier entry and by a pass carrier; a TOS or traffic class change in every "
                "compressed flow")
    rng = case.rng
    flows = []
    for port in (0, 1):
        flows += [
            (port, KindFlow(rng, "rtp", 4, CARRIER_COMPRESS)),
            (port, KindFlow(rng, "rtp", 6, CARRIER_COMPRESS, checksum=False)),
            (port, KindFlow(rng, "udp", 4, CARRIER_COMPRESS, ip_id="random")),
            (port, KindFlow(rng, "udp", 6, CARRIER_COMPRESS)),
            (port, KindFlow(rng, "ip", 4, CARRIER_COMPRESS_DEFAULT, protocol=1)),
            (port, KindFlow(rng, "ip", 6, CARRIER_COMPRESS_DEFAULT, protocol=6)),
            (port, KindFlow(rng, "udp", 4, CARRIER_DECOMPRESS_DEFAULT, checksum=port == 0)),
            (port, KindFlow(rng, "ip", 4, CARRIER_COMPRESS)),
            (port, KindFlow(rng, "rtp", 4, CARRIER_PASS_PORT0 + port)),
        ]
    # the flow passed by its classifier entry
    flows[7][1].dport = PASS_PORT_BASE + rng.randrange(0x1000)
    flows[16][1].dport = PASS_PORT_BASE + rng.randrange(0x1000)
    flows[7][1].kind = flows[16][1].kind = "udp"
    changes = [rng.randrange(12, 28) for _ in flows]
    packets = 96
    for number in range(packets):
        order = list(range(len(flows)))
        rng.shuffle(order)
        for index in order:
            port, flow = flows[index]
            if number == changes[index]:
                flow.tos ^= 0x20
            marker = 1 if number == 0 else 0
            if flow.kind == "rtp" and number > 8:
                if rng.random() < 0.06:
                    flow.ts = (flow.ts + rng.randrange(5, 60) * flow.step) & 0xFFFFFFFF
                    marker = 1
                elif rng.random() < 0.04:
                    marker = 1
            shape = rng.choice(("exact", "exact", "exact", "padded", "long"))
            case.add(port, flow.carrier, port, rng.choice((0, 0, 1, 3)), flow.frame(shape, marker))
    return case


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="dv/tests/cases", help="output folder")
    options = parser.parse_args()
    os.makedirs(options.out, exist_ok=True)
    for build in (perf_flows, mixed_modes):
        case = build()
        path = case.write(options.out)
        print(f"{path}: {len(case.lines)} frames")
    return 0


if __name__ == "__main__":
    sys.exit(main())
