#!/usr/bin/env python3
"""Parse egress frames back through scapy and check their headers against the original frames.

The egress file is written by the top-level testbench, one frame per line:
case line port meta length bytes, where case names a file in the cases folder and line is
the frame's index in it (counting frames only). A line '# frames N' states how many frames
the testbench wrote. Every miss is printed and the exit status is 1 if there is any.
"""

import argparse
import os
import struct
import sys

from scapy.layers.inet import IP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.rtp import RTP

MODE_PASS = 0
MODE_COMPRESS = 1
MODE_DECOMPRESS = 2

IP_FIELDS = ("version", "ihl", "tos", "len", "id", "flags", "frag", "ttl", "proto", "chksum", "src",
             "dst", "options")
IPV6_FIELDS = ("version", "tc", "fl", "plen", "nh", "hlim", "src", "dst")
UDP_FIELDS = ("sport", "dport", "len", "chksum")
RTP_FIELDS = ("version", "padding", "extension", "numsync", "marker", "payload_type", "sequence",
              "timestamp", "sourcesync")


def read_case(folder, name, cache):
    if name not in cache:
        frames = []
        with open(os.path.join(folder, name + ".txt"), encoding="ascii") as source:
            for line in source:
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.split()
                length = int(fields[4])
                frame = bytes.fromhex(fields[5]) if length else b""
                if len(frame) != length:
                    raise ValueError(f"{name}: frame {len(frames)} length field {length} != {len(frame)}")
                frames.append(frame)
        cache[name] = frames
    return cache[name]


def ones_complement_sum(data):
    if len(data) % 2:
        data += b"\x00"
    total = sum(struct.unpack(f"!{len(data) // 2}H", data))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def ipv4_checksum_ok(frame):
    ihl = (frame[0] & 0x0F) * 4
    if ihl < 20 or len(frame) < ihl:
        return None
    return ones_complement_sum(frame[:ihl]) == 0xFFFF


def udp_checksum_ok(frame):
    """None where the checksum cannot be judged (no UDP, or the datagram is cut short)."""
    version = frame[0] >> 4
    if version == 4:
        ihl = (frame[0] & 0x0F) * 4
        if len(frame) < ihl + 8 or frame[9] != 17:
            return None
        udp_at, src, dst = ihl, frame[12:16], frame[16:20]
    elif version == 6:
        if len(frame) < 48 or frame[6] != 17:
            return None
        udp_at, src, dst = 40, frame[8:24], frame[24:40]
    else:
        return None
    udp_length, checksum = struct.unpack("!HH", frame[udp_at + 4:udp_at + 8])
    if udp_length < 8 or udp_at + udp_length > len(frame):
        return None
    if version == 4 and checksum == 0:
        return True
    datagram = frame[udp_at:udp_at + udp_length]
    pseudo = src + dst + struct.pack("!xBH", 17, udp_length) if version == 4 else \
        src + dst + struct.pack("!I3xB", udp_length, 17)
    return ones_complement_sum(pseudo + datagram) == 0xFFFF


def layers(frame):
    """The IP, UDP and RTP layers as scapy sees them, each None where absent."""
    if not frame:
        return None, None, None
    version = frame[0] >> 4
    if version == 4:
        ip = IP(frame)
    elif version == 6:
        ip = IPv6(frame)
    else:
        return None, None, None
    udp = ip.getlayer(UDP)
    rtp = None
    if udp is not None:
        data = bytes(udp.payload)
        if len(data) >= 12 + 4 * (data[0] & 0x0F) and data[0] >> 6 == 2:
            rtp = RTP(data)
    return ip, udp, rtp


def compare_layer(label, fields, original, egress, misses):
    if original is None and egress is None:
        return
    if original is None or egress is None:
        misses.append(f"{label}: present in {'egress' if original is None else 'original'} only")
        return
    for field in fields:
        if field not in original.fields and field not in egress.fields:
            continue
        expected = original.getfieldval(field)
        seen = egress.getfieldval(field)
        if expected != seen:
            misses.append(f"{label}.{field}: expected {expected!r}, seen {seen!r}")


def check_headers(original, egress):
    misses = []
    original_ip, original_udp, original_rtp = layers(original)
    try:
        egress_ip, egress_udp, egress_rtp = layers(egress)
    except Exception as error:  # scapy raises assorted errors on malformed headers
        return [f"scapy cannot parse the egress frame: {error}"]
    ip_fields = IPV6_FIELDS if original and original[0] >> 4 == 6 else IP_FIELDS
    compare_layer("ip", ip_fields, original_ip, egress_ip, misses)
    compare_layer("udp", UDP_FIELDS, original_udp, egress_udp, misses)
    compare_layer("rtp", RTP_FIELDS, original_rtp, egress_rtp, misses)

    if egress and egress[0] >> 4 == 4:
        if ipv4_checksum_ok(egress) != ipv4_checksum_ok(original):
            misses.append(f"ipv4 header checksum valid {ipv4_checksum_ok(egress)}, "
                          f"original {ipv4_checksum_ok(original)}")
    if udp_checksum_ok(egress) != udp_checksum_ok(original):
        misses.append(f"udp checksum valid {udp_checksum_ok(egress)}, original {udp_checksum_ok(original)}")
    return misses


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("egress", help="egress file written by the testbench")
    parser.add_argument("--cases", default="dv/tests/cases", help="folder of the case files")
    options = parser.parse_args()

    cache = {}
    stated = None
    checked = 0
    failures = 0
    with open(options.egress, encoding="ascii") as source:
        for number, line in enumerate(source, 1):
            if line.startswith("# frames"):
                stated = int(line.split()[2])
                continue
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split()
            case, index, port, meta, length = fields[0], int(fields[1]), int(fields[2]), \
                int(fields[3], 16), int(fields[4])
            egress = bytes.fromhex(fields[5]) if length else b""
            where = f"{options.egress}:{number} ({case} frame {index}, port {port})"
            misses = []
            if len(egress) != length:
                misses.append(f"length field {length}, {len(egress)} bytes")
            original = read_case(options.cases, case, cache)[index]
            mode = (meta >> 27) & 0x3
            if mode == MODE_PASS:
                if egress != original:
                    first = next((i for i in range(min(len(egress), len(original)))
                                  if egress[i] != original[i]), min(len(egress), len(original)))
                    misses.append(f"pass-through bytes differ from byte {first} "
                                  f"(lengths {len(original)} and {len(egress)})")
                misses += check_headers(original, egress)
            elif mode == MODE_DECOMPRESS:
                misses += check_headers(original, egress)
                if len(egress) != len(original):
                    misses.append(f"frame length expected {len(original)}, seen {len(egress)}")
            else:
                misses.append(f"mode {mode} frames carry no header that scapy can check")
            checked += 1
            for miss in misses:
                print(f"MISS {where}: {miss}")
            failures += 1 if misses else 0

    if stated is None:
        print(f"MISS {options.egress}: no '# frames' line")
        failures += 1
    elif stated != checked:
        print(f"MISS {options.egress}: {stated} frames stated, {checked} read")
        failures += 1
    if checked == 0:
        print(f"MISS {options.egress}: no frames to check")
        failures += 1
    print(f"{'PASS' if failures == 0 else 'FAIL'} check_headers {options.egress}: {checked} frames, "
          f"{failures} with misses")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
