#!/usr/bin/env python3
"""Checks every field of transmitted frames captured by the top-level bench.

The bench writes one frame per line, "<cycle> <hex bytes>", when it runs with
+capture=<prefix>; each instance's transmit stream goes to <prefix>_a.txt and
<prefix>_b.txt under build/. This script parses them with scapy, independently
of the bench's own parser, and exits non-zero on the first file with a fault:

    python3 dv/tests/cases/check_capture.py build/capture_a.txt --mtu 4096
"""

import argparse
import struct
import sys
import zlib

from scapy.all import IP, UDP, Ether, IPv6, conf

conf.verb = 0
RESIDUE = 0x2144DF1C
OPCODES = {1: "SEND", 2: "WRITE", 3: "READ_REQUEST", 4: "READ_RESPONSE", 5: "ACK"}
ACK_REQ, ECN_ECHO, SACK_VALID, LAST, FIRST = 0x80, 0x40, 0x20, 0x10, 0x08
ECT0, NOT_ECT = 2, 0


def ones_complement_sum(data):
    total = sum(int.from_bytes(data[index:index + 2], "big") for index in range(0, len(data), 2))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def fields(transport):
    opcode, flags, syndrome = struct.unpack(">BBB", transport[0:3])
    message_id, offset, message_length, key, address = struct.unpack(">IIIIQ", transport[12:36])
    return dict(opcode=opcode, flags=flags, syndrome=syndrome, reserved=transport[3:5] + transport[8:9] + transport[36:37],
                dconn=int.from_bytes(transport[5:8], "big"), psn=int.from_bytes(transport[9:12], "big"),
                message_id=message_id, offset=offset, message_length=message_length, key=key, address=address,
                sack_base=int.from_bytes(transport[37:40], "big"), sack_map=struct.unpack(">Q", transport[40:48])[0])


def check_frame(data, args):
    faults = []

    def expect(condition, text):
        if not condition:
            faults.append(text)

    packet = Ether(data)
    expect(packet.type in (0x0800, 0x86DD), f"EtherType {packet.type:#06x}")
    if args.src_mac:
        expect(packet.src.lower() == args.src_mac.lower(), f"source MAC {packet.src}")
    if packet.type == 0x0800:
        ip = packet[IP]
        expect(ip.version == 4 and ip.ihl == 5, "IPv4 version or header length")
        expect(ip.len == len(data) - 14, f"IPv4 total length {ip.len} for a {len(data)}-byte frame")
        expect(ip.id == 0 and ip.flags == "DF" and ip.frag == 0, "IPv4 identification or flags")
        expect(ip.ttl == 64 and ip.proto == 17, "IPv4 TTL or protocol")
        expect(ip.tos >> 2 == 0, "IPv4 DSCP")
        ecn = ip.tos & 3
        expect(ones_complement_sum(data[14:34]) == 0xFFFF, "IPv4 header checksum")
        udp = packet[UDP]
        expect(udp.chksum == 0, "UDP checksum is not zero on IPv4")
        transport = bytes(data[42:])
    elif packet.type == 0x86DD:
        ip = packet[IPv6]
        expect(ip.version == 6 and ip.fl == 0 and ip.nh == 17 and ip.hlim == 64, "IPv6 fixed fields")
        expect(ip.plen == len(data) - 54, f"IPv6 payload length {ip.plen}")
        expect(ip.tc >> 2 == 0, "IPv6 DSCP")
        ecn = ip.tc & 3
        udp = packet[UDP]
        sent = udp.chksum
        rebuilt = IPv6(bytes(data[14:]))
        del rebuilt[UDP].chksum
        expect(sent != 0 and IPv6(bytes(rebuilt))[UDP].chksum == sent, "UDP checksum on IPv6")
        transport = bytes(data[62:])
    else:
        return faults
    expect(udp.dport == args.udp_port, f"UDP destination port {udp.dport:#06x}")
    expect(udp.len == len(transport) + 8, f"UDP length {udp.len}")
    expect(len(transport) >= 52, "transport shorter than its header and trailer")
    if faults or len(transport) < 52:
        return faults

    expect(zlib.crc32(transport) == RESIDUE, "CRC trailer")
    header = fields(transport)
    payload = len(transport) - 52
    opcode = header["opcode"]
    expect(opcode in OPCODES, f"opcode {opcode}")
    expect(header["reserved"] == b"\0\0\0\0", "reserved header bytes")
    expect(header["flags"] & 0x07 == 0, "reserved flag bits")
    if opcode == 5:
        expect(ecn == NOT_ECT, "ACK frame not sent Not-ECT")
        expect(payload == 0, "ACK with a payload")
        expect(header["sack_base"] == header["psn"], "SACK base differs from the cumulative PSN")
        expect(header["sack_map"] & 1 == 0, "SACK bit 0 set")
        expect(bool(header["flags"] & SACK_VALID) == (header["sack_map"] != 0), "SACK_VALID against the bitmap")
        expect(header["flags"] & (FIRST | LAST | ACK_REQ) == 0, "data flags on an ACK")
        expect(header["syndrome"] <= 3, f"syndrome {header['syndrome']}")
        expect(header["message_id"] >> 24 == 0, "NAK PSN wider than 24 bits")
        if header["syndrome"] == 0:
            expect(header["message_id"] == 0, "message id on an ACK that is not a NAK")
        expect(header["offset"] == 0 and header["message_length"] == 0, "offset or length on an ACK")
        expect(header["key"] == 0 and header["address"] == 0, "key or address on an ACK")
        return faults

    expect(ecn == ECT0, "data frame not sent ECT(0)")
    expect(header["syndrome"] == 0, "syndrome on a data packet")
    expect(header["sack_base"] == 0 and header["sack_map"] == 0, "SACK fields on a data packet")
    expect(header["flags"] & (ECN_ECHO | SACK_VALID) == 0, "ACK flags on a data packet")
    expect(header["message_id"] >> 16 == 0, "message id wider than 16 bits")
    first = bool(header["flags"] & FIRST)
    last = bool(header["flags"] & LAST)
    expect(first == (header["offset"] == 0), "FIRST against the offset")
    if last:
        expect(header["flags"] & ACK_REQ, "last packet of a message without ACK_REQ")
    if opcode == 3:
        expect(payload == 16 and first and last, "READ_REQUEST payload or flags")
        expect(header["offset"] == 0 and header["message_length"] < 1 << 31, "READ_REQUEST offset or length")
        return faults
    if opcode == 1:
        expect(header["key"] == 0 and header["address"] == 0, "key or address on a SEND")
    expect(header["offset"] + payload <= header["message_length"] or header["message_length"] == 0,
           "payload past the message length")
    expect(last == (header["offset"] + payload == header["message_length"]), "LAST against the message length")
    if args.mtu:
        expect(payload <= args.mtu, f"payload of {payload} bytes over the MTU")
        expect(header["offset"] % args.mtu == 0, "offset not a multiple of the MTU")
        if not last:
            expect(payload == args.mtu, "packet other than the last shorter than the MTU")
    return faults


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("captures", nargs="+")
    parser.add_argument("--mtu", type=int, default=0, help="MTU in bytes when every connection uses one")
    parser.add_argument("--udp-port", type=lambda text: int(text, 0), default=0x12B8)
    parser.add_argument("--src-mac", default="")
    args = parser.parse_args()

    status = 0
    for path in args.captures:
        frames = 0
        bad = 0
        with open(path) as handle:
            for line_number, line in enumerate(handle, 1):
                parts = line.split()
                if len(parts) != 2:
                    continue
                frames += 1
                faults = check_frame(bytes.fromhex(parts[1]), args)
                if faults:
                    bad += 1
                    if bad <= 20:
                        print(f"FAIL {path}:{line_number} cycle {parts[0]}: {'; '.join(faults)}")
        if frames == 0:
            print(f"FAIL {path}: no frames")
            status = 1
        elif bad:
            print(f"FAIL {path}: {bad} of {frames} frames")
            status = 1
        else:
            print(f"PASS {path}: {frames} frames")
    return status


if __name__ == "__main__":
    sys.exit(main())
