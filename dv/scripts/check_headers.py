#!/usr/bin/env python3
"""Parse egress frames back through scapy and check their headers against the original frames.

The egress file is written by the top-level testbench, one frame per line:
case line port meta length bytes, where case names a file in the cases folder and line is
the frame's index in it (counting frames only). A line '# frames N' states how many frames
the testbench wrote. Every miss is printed and the exit status is 1 if there is any.

A compressed frame is checked against its original from the compressed header layouts and the
CRC image of the interface specification: common bytes, unchanged bytes behind the compressed
region, every field an IR or IR-DYN carries, and the CRC of both from an implementation of its
own (zlib.crc32 for the 32-bit setting).

A test that programs CRC registers or formats of its own states them in comment lines, and each
compressed packet is then checked against its own CRC as well:
'# crc BANK WIDTH POLYNOMIAL INITIAL FINAL_XOR CONFIG' (hex words, CONFIG bit 0 reflect input and
bit 1 reflect output), '# bank PORT BANK' for the bank of the frames of a port that follow,
'# format INDEX TYPE CRC_BITS LENGTH MARKER IP_ID K_SN K_TS' (decimal) and '# require crc WIDTH...',
which fails the run unless compressed packets of every width listed were checked.
"""

import argparse
import os
import struct
import sys
import zlib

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

PACKET_COMPRESSED = 0
PACKET_IR_DYN = 1
PACKET_IR = 2
IR_PREFIX = 16
COMPRESSED_LONGEST = 19
KIND_UDP = 1
KIND_UDP_RTP = 2

# example CRC settings: width, polynomial, initial value, final XOR, reflect in, reflect out,
# and the check value over "123456789"
CRC_SETTINGS = {
    8: (8, 0x07, 0xFF, 0x00, True, True, 0xD0),
    7: (7, 0x4F, 0x7F, 0x00, True, True, 0x53),
    3: (3, 0x3, 0x7, 0x0, True, True, 0x6),
}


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


def crc_bits(data, width, poly, init, xor_out, reflect_in, reflect_out):
    mask = (1 << width) - 1
    register = init
    for byte in data:
        for bit in (range(8) if reflect_in else range(7, -1, -1)):
            feedback = ((register >> (width - 1)) ^ (byte >> bit)) & 1
            register = (register << 1) & mask
            if feedback:
                register ^= poly
    if reflect_out:
        register = int(f"{register:0{width}b}"[::-1], 2)
    return register ^ xor_out


ZLIB_SETTING = (32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, True, True)


class Program:
    """CRC registers per bank, the bank of each port and the format table, as the test states
    them. A context's kind, timestamp stride and last sequence number are learned from its IR and
    IR-DYN packets."""

    def __init__(self):
        self.banks = {}
        self.port_bank = {}
        self.formats = {}
        self.required = set()
        self.checked = {}
        self.contexts = {}

    def directive(self, words):
        if words[0] == "crc":
            bank, width = int(words[1]), int(words[2])
            polynomial, initial, final_xor, config = (int(word, 16) for word in words[3:7])
            mask = (1 << width) - 1
            self.banks.setdefault(bank, {})[width] = (width, polynomial & mask, initial & mask,
                                                      final_xor & mask, bool(config & 1),
                                                      bool(config & 2))
        elif words[0] == "bank":
            self.port_bank[int(words[1])] = int(words[2])
        elif words[0] == "format":
            index, packet_type, crc_width, length, marker, ip_id, k_sn, k_ts = map(int, words[1:9])
            self.formats[index] = dict(type=packet_type, crc=crc_width, length=length,
                                       marker=marker, ip_id=ip_id, k_sn=k_sn, k_ts=k_ts)
        elif words[0] == "require":
            self.required |= {int(word) for word in words[2:]}

    def format_crc(self, index):
        entry = self.formats.get(index)
        return entry["crc"] if entry else None

    def crc(self, width, data, port):
        setting = self.banks.get(self.port_bank.get(port, 0), {}).get(width)
        if setting is None:
            return crc(width, data)
        if setting == ZLIB_SETTING:
            return zlib.crc32(data)
        return crc_bits(data, *setting)


def crc(width, data):
    if width == 32:
        return zlib.crc32(data)
    return crc_bits(data, *CRC_SETTINGS[width][:6])


class Fields:
    """The fields of an IPv4 or IPv6 frame at byte 0 under one profile kind, as the CRC image
    names them. IP-only and UDP carry the compressor's own sequence number, which the caller
    takes from the packet."""

    def __init__(self, frame, kind=KIND_UDP_RTP):
        self.kind = kind
        self.ipv6 = frame[0] >> 4 == 6
        if self.ipv6:
            self.ip_bytes = 40
            self.tos = ((frame[0] & 0x0F) << 4) | (frame[1] >> 4)
            self.flow_label = ((frame[1] & 0x0F) << 16) | (frame[2] << 8) | frame[3]
            self.ip_length = struct.unpack("!H", frame[4:6])[0]
            self.protocol, self.ttl = frame[6], frame[7]
            self.src, self.dst = frame[8:24], frame[24:40]
            self.ip_id, self.df = 0, 0
        else:
            self.ip_bytes = (frame[0] & 0x0F) * 4
            self.tos = frame[1]
            self.flow_label = 0
            self.ip_length, self.ip_id = struct.unpack("!HH", frame[2:6])
            self.df = (frame[6] >> 6) & 1
            self.ttl, self.protocol = frame[8], frame[9]
            self.src, self.dst = frame[12:16], frame[16:20]
            if len(self.dst) != 4:
                raise IndexError("IPv4 header cut short")
        self.region = self.ip_bytes
        self.sport = self.dport = self.udp_checksum = 0
        self.padding = self.marker = self.payload_type = 0
        self.sn = self.timestamp = self.ssrc = 0
        if kind in (KIND_UDP, KIND_UDP_RTP):
            udp = self.ip_bytes
            self.sport, self.dport, _, self.udp_checksum = struct.unpack("!HHHH", frame[udp:udp + 8])
            self.region = udp + 8
        if kind == KIND_UDP_RTP:
            rtp = self.region
            self.padding = (frame[rtp] >> 5) & 1
            self.marker = frame[rtp + 1] >> 7
            self.payload_type = frame[rtp + 1] & 0x7F
            self.sn, self.timestamp, self.ssrc = struct.unpack("!HII", frame[rtp + 2:rtp + 12])
            self.region = rtp + 12
        self.checksum_present = int(self.udp_checksum != 0)
        self.flags = self.df | (self.checksum_present << 1) | (self.padding << 2)

    def rtp(self):
        return self.kind == KIND_UDP_RTP

    def kind_byte(self):
        return (self.kind << 6) | (int(self.ipv6) << 5)

    def scaled(self, stride):
        if not self.rtp():
            return 0, 0
        unit = stride or 1
        return self.timestamp // unit, self.timestamp % unit

    def image(self, stride, with_timestamp, with_length):
        stride = stride if self.rtp() else 0
        scaled, residue = self.scaled(stride)
        data = bytes([self.kind_byte(), self.protocol]) + self.src + self.dst
        if self.ipv6:
            data += self.flow_label.to_bytes(3, "big")
        if self.kind in (KIND_UDP, KIND_UDP_RTP):
            data += struct.pack("!HH", self.sport, self.dport)
        if self.rtp():
            data += struct.pack("!IB", self.ssrc, self.marker)
        data += struct.pack("!HHH", self.sn, (scaled - self.sn) & 0xFFFF if self.rtp() else 0,
                            (self.ip_id - self.sn) & 0xFFFF if not self.ipv6 else 0)
        if with_timestamp:
            data += struct.pack("!I", scaled & 0xFFFFFFFF)
        if with_length:
            data += struct.pack("!H", self.ip_length)
        data += struct.pack("!H", self.udp_checksum)
        data += struct.pack("!IHBBBB", residue, stride, self.payload_type, self.tos, self.ttl,
                            self.flags)
        return data


def check_crc(label, sent, width_bytes, image, misses, program=None, port=0):
    """An IR or IR-DYN carries CRC-8 or CRC-32, as its format entry says."""
    width = 8 if width_bytes == 1 else 32
    expected = program.crc(width, image, port) if program else crc(width, image)
    if sent != expected:
        misses.append(f"{label} CRC-{width} {sent:0{width // 4}x}, expected {expected:0{width // 4}x}")


def bit_field(data, start, count):
    value = 0
    for position in range(start, start + count):
        value = (value << 1) | ((data[position // 8] >> (7 - position % 8)) & 1)
    return value


def check_compressed_format(header, fields, context, entry, program, port, misses):
    """A compressed packet against its format entry: the LSBs it carries and its CRC over the
    image of the original. IP-only and UDP contexts take their sequence number from the packet
    before them."""
    k_sn, k_ts = entry["k_sn"], entry["k_ts"]
    bits = k_sn + k_ts + 16 * entry["ip_id"] + entry["crc"]
    length = 3 + (bits + 7) // 8 + 2 * entry["length"] + 2 * fields.checksum_present
    if len(header) != length:
        misses.append(f"compressed header of {len(header)} bytes, its format gives {length}")
        return
    if not fields.rtp():
        fields.sn = (context.get("sn", 0) + 1) & 0xFFFF
    stride = context.get("stride", 0)
    scaled = fields.scaled(stride)[0] & 0xFFFFFFFF
    at = 24
    sent = bit_field(header, at, k_sn)
    if sent != fields.sn & ((1 << k_sn) - 1):
        misses.append(f"SN bits {sent:x}, expected the low {k_sn} of {fields.sn:04x}")
    at += k_sn
    if k_ts:
        sent = bit_field(header, at, k_ts)
        if sent != scaled & ((1 << k_ts) - 1):
            misses.append(f"TS_scaled bits {sent:x}, expected the low {k_ts} of {scaled:08x}")
        at += k_ts
    if entry["ip_id"]:
        sent = bit_field(header, at, 16)
        if sent != fields.ip_id:
            misses.append(f"IP ID {sent:04x}, expected {fields.ip_id:04x}")
        at += 16
    sent = bit_field(header, at, entry["crc"])
    at = 3 + (bits + 7) // 8
    if entry["length"]:
        if struct.unpack("!H", header[at:at + 2])[0] != fields.ip_length:
            misses.append(f"length field {header[at:at + 2].hex()}, expected {fields.ip_length:04x}")
        at += 2
    if fields.checksum_present and struct.unpack("!H", header[at:at + 2])[0] != fields.udp_checksum:
        misses.append(f"UDP checksum {header[at:at + 2].hex()}, expected {fields.udp_checksum:04x}")
    expected = program.crc(entry["crc"], fields.image(stride, k_ts > 0, entry["length"]), port)
    if sent != expected:
        misses.append(f"compressed CRC-{entry['crc']} {sent:x}, expected {expected:x}")
    program.checked[entry["crc"]] = program.checked.get(entry["crc"], 0) + 1


def check_compressed(original, egress, meta, kinds, port, program=None):
    """kinds holds the kind each context of a port last stated in an IR or IR-DYN, because a
    compressed packet does not carry it. UDP-RTP is assumed for a context not seen."""
    if len(egress) < 4 or not egress[0] & 0x80:
        return [f"no compressed header (first byte {egress[0] if egress else 0:02x})"]
    misses = []
    cid = ((egress[0] & 0x7F) << 8) | egress[1]
    if not (meta >> 15) & 1 or cid != meta & 0x7FFF:
        misses.append(f"CID {cid} on the wire, meta context {meta & 0x7FFF} valid {(meta >> 15) & 1}")
    if egress[2] & 0x0F != (meta >> 16) & 0x0F:
        misses.append(f"format {egress[2] & 0x0F} on the wire, meta format {(meta >> 16) & 0x0F}")
    if egress[2] & 0x10:
        misses.append("byte 2 bit 4 set")
    packet_type = egress[2] >> 6
    marker = (egress[2] >> 5) & 1
    if packet_type in (PACKET_IR, PACKET_IR_DYN):
        kind = egress[3] >> 6
        if kind > KIND_UDP_RTP:
            return misses + [f"kind 3 in byte 3 ({egress[3]:02x})"]
        kinds[(port, cid)] = kind
    else:
        kind = kinds.get((port, cid), KIND_UDP_RTP)
    try:
        fields = Fields(original, kind)
    except (IndexError, struct.error):
        return misses + [f"original frame does not hold the headers of kind {kind} at byte 0"]
    rest = original[fields.region:]
    header = egress[:len(egress) - len(rest)]
    if egress[len(header):] != rest or len(header) < 4:
        return misses + [f"bytes behind the compressed header differ from the original's behind "
                         f"byte {fields.region}"]
    if packet_type == PACKET_IR:
        if len(header) != IR_PREFIX + fields.region or header[IR_PREFIX:] != original[:fields.region]:
            misses.append(f"IR of {len(header)} header bytes does not embed the original headers")
        if marker or header[3] != fields.kind_byte():
            misses.append(f"IR marker bit {marker}, kind byte {header[3]:02x}, expected "
                          f"{fields.kind_byte():02x}")
        sn, stride, scaled = struct.unpack("!HHI", header[4:12])
        if not fields.rtp():
            fields.sn = sn
            if stride:
                misses.append(f"IR of kind {kind} with timestamp stride {stride}")
        if sn != fields.sn or scaled != fields.scaled(stride)[0]:
            misses.append(f"IR SN {sn} TS_scaled {scaled} at stride {stride}, expected "
                          f"{fields.sn} and {fields.scaled(stride)[0]}")
        image = fields.image(stride, True, True)
        if program is not None:
            program.contexts[(port, cid)] = dict(sn=fields.sn, stride=stride if fields.rtp() else 0)
        if header[12:15] == bytes(3) and not (program and program.format_crc(egress[2] & 0x0F) == 32):
            check_crc("IR", header[15], 1, image, misses, program, port)
        else:
            check_crc("IR", struct.unpack("!I", header[12:16])[0], 4, image, misses, program, port)
    elif packet_type == PACKET_IR_DYN:
        flags = (fields.checksum_present << 4) | (fields.padding << 3) | (fields.df << 2)
        if header[3] != fields.kind_byte() | flags or marker != fields.marker:
            misses.append(f"IR-DYN byte 3 {header[3]:02x} marker {marker}, expected "
                          f"{fields.kind_byte() | flags:02x} and {fields.marker}")
        if not fields.rtp():
            fields.sn = struct.unpack("!H", header[8:10])[0]
        stride = struct.unpack("!H", header[12:14])[0] if fields.rtp() else 0
        scaled, residue = fields.scaled(stride)
        expected = struct.pack("!BBBBHHHIIH", fields.tos, fields.ttl, fields.payload_type, 0,
                               fields.sn, fields.ip_id, stride, scaled, residue, fields.ip_length)
        at = 24
        if fields.checksum_present:
            expected += struct.pack("!H", fields.udp_checksum)
            at += 2
        if header[4:at] != expected:
            misses.append(f"IR-DYN fields {header[4:at].hex()}, expected {expected.hex()}")
        if program is not None:
            program.contexts[(port, cid)] = dict(sn=fields.sn, stride=stride)
        if len(header) - at not in (1, 4):
            misses.append(f"IR-DYN of {len(header)} bytes leaves {len(header) - at} for its CRC")
        else:
            check_crc("IR-DYN", int.from_bytes(header[at:], "big"), len(header) - at,
                      fields.image(stride, True, True), misses, program, port)
    elif packet_type == PACKET_COMPRESSED:
        if len(header) > COMPRESSED_LONGEST:
            misses.append(f"compressed header of {len(header)} bytes")
        if fields.marker and not marker:
            misses.append("RTP marker set and not carried")
        entry = program.formats.get(egress[2] & 0x0F) if program else None
        if entry is not None:
            context = program.contexts.get((port, cid))
            if context is None:
                misses.append(f"compressed packet of CID {cid} before any IR or IR-DYN of it")
            else:
                check_compressed_format(header, fields, context, entry, program, port, misses)
                context["sn"] = fields.sn
    else:
        misses.append("packet type 3")
    return misses


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("egress", help="egress file written by the testbench")
    parser.add_argument("--cases", default="dv/tests/cases", help="folder of the case files")
    options = parser.parse_args()

    for width, setting in CRC_SETTINGS.items():
        if crc(width, b"123456789") != setting[6]:
            print(f"MISS CRC-{width} check value {crc(width, b'123456789'):x}, expected {setting[6]:x}")
            return 1

    cache = {}
    kinds = {}
    program = Program()
    stated = None
    checked = 0
    failures = 0
    with open(options.egress, encoding="ascii") as source:
        for number, line in enumerate(source, 1):
            if line.startswith("# frames"):
                stated = int(line.split()[2])
                continue
            if line.startswith("# ") and line.split()[1] in ("crc", "bank", "format", "require"):
                program.directive(line.split()[1:])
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
            elif mode == MODE_COMPRESS:
                misses += check_compressed(original, egress, meta & 0x7FFFFFFF, kinds, port,
                                           program if program.formats or program.banks else None)
            else:
                misses.append(f"mode {mode} is never sent")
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
    for width in sorted(program.required):
        if not program.checked.get(width):
            print(f"MISS {options.egress}: no compressed packet with CRC-{width} was checked")
            failures += 1
    if program.checked:
        print("INFO check_headers compressed CRCs checked: " +
              ", ".join(f"CRC-{width} {count}" for width, count in sorted(program.checked.items())))
    print(f"{'PASS' if failures == 0 else 'FAIL'} check_headers {options.egress}: {checked} frames, "
          f"{failures} with misses")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
