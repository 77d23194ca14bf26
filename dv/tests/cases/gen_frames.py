#!/usr/bin/env python3
"""Writes the receive frame cases that the top-level bench injects.

Each case is one frame in <name>.hex (bytes in hex, frame order) and one row
of cases.tsv naming the expected outcome. setup.svh holds the addresses,
connection numbers and PSNs that the bench must program so that the good
frames are admitted. All three are generated; rerun with

    python3 -m pip install scapy
    python3 dv/tests/cases/gen_frames.py

from the repository root. The frames are fixed, so a rerun writes the same
files.
"""

import os
import struct
import zlib

from scapy.all import IP, UDP, Ether, IPv6, IPv6ExtHdrHopByHop, Raw, conf

conf.verb = 0
HERE = os.path.dirname(os.path.abspath(__file__))

# SETUP OF THE INSTANCE UNDER TEST
LOCAL_MAC = "02:56:54:52:00:0a"
PEER_MAC = "02:56:54:52:00:0b"
LOCAL_IP4 = "10.0.0.10"
PEER_IP4 = "10.0.0.11"
LOCAL_IP6 = "fd00::a"
PEER_IP6 = "fd00::b"
UDP_PORT = 0x12B8
PEER_SPORT = 0xC0DE
MTU = 1024

REGION_INDEX = 5
REGION_KEY = (0x5 << 10) | REGION_INDEX
REGION_PD = 7
REGION_VA = 0x0000_7000_0000_0000
REGION_LENGTH = 0x10000
RECV_BUFFER_VA = REGION_VA + 0x8000
RECV_BUFFER_LENGTH = 0x1000
READ_SINK_KEY = 0x0000_2C0B
READ_SINK_VA = 0x0000_6000_0000_1000

# One connection per IP version: index, local and remote numbers, PSNs
CONNECTIONS = {
    4: dict(index=1, local=0x010001, remote=0x020001, recv_psn=0x000100, send_psn=0x000500),
    6: dict(index=2, local=0x010002, remote=0x020002, recv_psn=0xFFFFFE, send_psn=0x000600),
}

OPCODES = dict(SEND=1, WRITE=2, READ_REQUEST=3, READ_RESPONSE=4, ACK=5)
FLAG_ACK_REQ = 0x80
FLAG_LAST = 0x10
FLAG_FIRST = 0x08


def transport(opcode, dconn, psn, flags=FLAG_FIRST | FLAG_LAST, msg_id=0, offset=0, msg_len=0, key=0,
              vaddr=0, sack_base=0, sack_map=0, syndrome=0):
    """The 48-byte transport header, big-endian."""
    return (struct.pack(">BBBxx", opcode, flags, syndrome) + dconn.to_bytes(3, "big") + b"\0" +
            psn.to_bytes(3, "big") + struct.pack(">IIIIQ", msg_id, offset, msg_len, key, vaddr) + b"\0" +
            sack_base.to_bytes(3, "big") + struct.pack(">Q", sack_map))


def with_crc(body, damage=False):
    crc = zlib.crc32(body)
    if damage:
        crc ^= 0x00010000
    return body + struct.pack("<I", crc)


def frame(version, body, ecn=2, sport=PEER_SPORT, dport=UDP_PORT, src=None, dst_mac=LOCAL_MAC):
    """Ethernet, IP and UDP around a transport body that already has its CRC."""
    if version == 4:
        ip = IP(src=src or PEER_IP4, dst=LOCAL_IP4, tos=ecn, id=0, flags="DF", ttl=64)
        udp = UDP(sport=sport, dport=dport, chksum=0)
    else:
        ip = IPv6(src=src or PEER_IP6, dst=LOCAL_IP6, tc=ecn, hlim=64)
        udp = UDP(sport=sport, dport=dport)
    return Ether(src=PEER_MAC, dst=dst_mac) / ip / udp / Raw(body)


def payload(length, seed):
    return bytes((seed * 31 + index * 7) & 0xFF for index in range(length))


class Cases:
    def __init__(self):
        self.rows = []
        self.expected_psn = {version: CONNECTIONS[version]["recv_psn"] for version in (4, 6)}
        self.target = 0x1000

    def add(self, name, version, packet, expect, note):
        data = bytes(packet) if not isinstance(packet, (bytes, bytearray)) else bytes(packet)
        with open(os.path.join(HERE, name + ".hex"), "w") as handle:
            for start in range(0, len(data), 32):
                handle.write(" ".join(f"{byte:02x}" for byte in data[start:start + 32]) + "\n")
        self.rows.append((name, version, CONNECTIONS[version]["index"], expect, len(data), note))

    def next_target(self):
        """A fresh 256-byte slot in the region for each WRITE, so a missed drop shows in memory."""
        address = REGION_VA + self.target
        self.target += 0x100
        return address

    def write_body(self, version, psn=None, length=200, crc_damage=False, dconn=None, opcode=OPCODES["WRITE"],
                   offset=0, msg_len=None, address=None):
        connection = CONNECTIONS[version]
        psn = self.expected_psn[version] if psn is None else psn
        data = payload(length, psn & 0xFF)
        header = transport(opcode, connection["local"] if dconn is None else dconn, psn,
                           flags=FLAG_FIRST | FLAG_LAST | FLAG_ACK_REQ, msg_id=0, offset=offset,
                           msg_len=length if msg_len is None else msg_len, key=REGION_KEY,
                           vaddr=self.next_target() if address is None else address)
        return with_crc(header + data, crc_damage)

    def admitted(self, version):
        self.expected_psn[version] = (self.expected_psn[version] + 1) & 0xFFFFFF


def generate():
    cases = Cases()

    for version in (4, 6):
        connection = CONNECTIONS[version]
        tag = f"ipv{version}"

        # Good frames of each opcode
        cases.add(f"{tag}_write", version, frame(version, cases.write_body(version)), "ADMIT",
                  "WRITE of 200 bytes at the expected PSN")
        cases.admitted(version)
        body = transport(OPCODES["SEND"], connection["local"], cases.expected_psn[version],
                         flags=FLAG_FIRST | FLAG_LAST | FLAG_ACK_REQ, msg_id=0, msg_len=300)
        cases.add(f"{tag}_send", version, frame(version, with_crc(body + payload(300, 3))), "ADMIT",
                  "SEND of 300 bytes for receive sequence 0")
        cases.admitted(version)
        body = transport(OPCODES["ACK"], connection["local"], connection["send_psn"], flags=0,
                         sack_base=connection["send_psn"])
        cases.add(f"{tag}_ack", version, frame(version, with_crc(body), ecn=0), "ACK",
                  "ACK with the cumulative PSN equal to the oldest unacknowledged PSN")
        sink = struct.pack(">IIQ", READ_SINK_KEY, 0, READ_SINK_VA)
        body = transport(OPCODES["READ_REQUEST"], connection["local"], cases.expected_psn[version],
                         flags=FLAG_FIRST | FLAG_LAST | FLAG_ACK_REQ, msg_id=0, msg_len=100, key=REGION_KEY,
                         vaddr=REGION_VA + 0x40)
        cases.add(f"{tag}_read_request", version, frame(version, with_crc(body + sink)), "ADMIT",
                  "READ_REQUEST of 100 bytes, answered by one READ_RESPONSE")
        cases.admitted(version)
        body = transport(OPCODES["READ_RESPONSE"], connection["local"], cases.expected_psn[version],
                         flags=FLAG_FIRST | FLAG_LAST, msg_id=7, msg_len=64, key=REGION_KEY,
                         vaddr=cases.next_target())
        cases.add(f"{tag}_read_response", version, frame(version, with_crc(body + payload(64, 9))), "INVALID",
                  "READ_RESPONSE for a read sequence that is not outstanding")

        # Malformed frames, each a WRITE at the expected PSN with one fault
        good = frame(version, cases.write_body(version))
        data = bytearray(bytes(good))
        data[12:14] = b"\x88\xb5"
        cases.add(f"{tag}_bad_ethertype", version, data, "ETHERTYPE", "EtherType 0x88B5")
        cases.add(f"{tag}_bad_dst_mac", version,
                  frame(version, cases.write_body(version), dst_mac="02:56:54:52:00:0c"), "DST_MAC",
                  "destination MAC of another station")
        cases.add(f"{tag}_bad_udp_port", version, frame(version, cases.write_body(version), dport=4791),
                  "UDP_PORT", "UDP destination port 4791")
        cases.add(f"{tag}_bad_crc", version, frame(version, cases.write_body(version, crc_damage=True)), "CRC",
                  "one CRC trailer bit flipped, every other checksum correct")
        data = bytes(frame(version, cases.write_body(version)))
        if version == 4:
            cases.add(f"{tag}_truncated", version, data[:len(data) - 40], "LENGTH",
                      "frame cut 40 bytes short of its IP length")
        else:
            cases.add(f"{tag}_truncated", version, data[:len(data) - 40], "UDP_CSUM",
                      "frame cut 40 bytes short, so its UDP checksum fails first")
        cases.add(f"{tag}_padded", version, data + bytes(8), "LENGTH", "8 bytes beyond the IP length")
        body = cases.write_body(version, opcode=0x09)
        cases.add(f"{tag}_bad_opcode", version, frame(version, body), "OPCODE", "opcode 9 with a correct CRC")
        cases.add(f"{tag}_unknown_conn", version, frame(version, cases.write_body(version, dconn=0x0ABCDE)),
                  "UNKNOWN_CONN", "destination connection not in the hash table")
        other = "10.0.0.99" if version == 4 else "fd00::99"
        cases.add(f"{tag}_src_mismatch", version, frame(version, cases.write_body(version), src=other),
                  "SRC_MISMATCH", "source address of another peer")
        psn = (cases.expected_psn[version] + 100) & 0xFFFFFF
        cases.add(f"{tag}_out_of_window", version, frame(version, cases.write_body(version, psn=psn)), "WINDOW",
                  "PSN 100 beyond the expected PSN")
        psn = (cases.expected_psn[version] - 3) & 0xFFFFFF
        cases.add(f"{tag}_duplicate", version, frame(version, cases.write_body(version, psn=psn)), "DUPLICATE",
                  "PSN of the WRITE admitted first")
        cases.add(f"{tag}_over_mtu", version, frame(version, cases.write_body(version, length=MTU + 64)),
                  "INVALID", "payload longer than the 1 KiB MTU")
        cases.add(f"{tag}_out_of_bounds", version,
                  frame(version, cases.write_body(version, address=REGION_VA + REGION_LENGTH - 100)), "ACCESS",
                  "WRITE running 100 bytes past the end of its region")
        body = transport(OPCODES["READ_REQUEST"], connection["local"], cases.expected_psn[version],
                         flags=FLAG_FIRST | FLAG_LAST, msg_len=64, key=REGION_KEY, vaddr=REGION_VA)
        cases.add(f"{tag}_short_read_request", version, frame(version, with_crc(body + sink[:8])), "LENGTH",
                  "READ_REQUEST with an 8-byte payload")
        body = transport(OPCODES["ACK"], connection["local"], (connection["send_psn"] + 5) & 0xFFFFFF, flags=0,
                         sack_base=(connection["send_psn"] + 5) & 0xFFFFFF)
        cases.add(f"{tag}_ack_ahead", version, frame(version, with_crc(body), ecn=0), "WINDOW",
                  "ACK for a PSN that was never sent")

    # IPv4 only
    version = 4
    data = bytes(frame(version, cases.write_body(version)))
    broken = bytearray(data)
    broken[24] ^= 0x01
    cases.add("ipv4_bad_ip_checksum", version, broken, "IP_CSUM", "IPv4 header checksum off by one bit")
    packet = Ether(src=PEER_MAC, dst=LOCAL_MAC) / IP(
        src=PEER_IP4, dst=LOCAL_IP4, tos=2, id=0, flags="DF", ttl=64,
        options=[b"\x01\x01\x01\x00"]) / UDP(sport=PEER_SPORT, dport=UDP_PORT, chksum=0) / Raw(
            cases.write_body(version))
    cases.add("ipv4_options", version, packet, "IP_HEADER", "IPv4 header of 24 bytes with four option bytes")
    packet = Ether(src=PEER_MAC, dst=LOCAL_MAC) / IP(
        src=PEER_IP4, dst=LOCAL_IP4, tos=2, id=0, flags="MF", ttl=64) / UDP(
            sport=PEER_SPORT, dport=UDP_PORT, chksum=0) / Raw(cases.write_body(version))
    cases.add("ipv4_fragment", version, packet, "IP_HEADER", "more-fragments flag set")
    cases.add("ipv4_bad_dst_ip", version, Ether(src=PEER_MAC, dst=LOCAL_MAC) / IP(
        src=PEER_IP4, dst="10.0.0.12", tos=2, id=0, flags="DF", ttl=64) / UDP(
            sport=PEER_SPORT, dport=UDP_PORT, chksum=0) / Raw(cases.write_body(version)), "DST_IP",
              "IPv4 destination of another station")
    packet = Ether(src=PEER_MAC, dst=LOCAL_MAC) / IP(
        src=PEER_IP4, dst=LOCAL_IP4, tos=2, id=0, flags="DF", ttl=64) / UDP(
            sport=PEER_SPORT, dport=UDP_PORT) / Raw(cases.write_body(version))
    cases.add("ipv4_udp_checksum", version, packet, "ADMIT", "WRITE with a correct non-zero UDP checksum")
    cases.admitted(version)
    data = bytearray(bytes(Ether(src=PEER_MAC, dst=LOCAL_MAC) / IP(
        src=PEER_IP4, dst=LOCAL_IP4, tos=2, id=0, flags="DF", ttl=64) / UDP(
            sport=PEER_SPORT, dport=UDP_PORT) / Raw(cases.write_body(version))))
    data[40] ^= 0x80
    cases.add("ipv4_bad_udp_checksum", version, data, "UDP_CSUM", "non-zero UDP checksum that is wrong")

    # IPv6 only
    version = 6
    packet = Ether(src=PEER_MAC, dst=LOCAL_MAC) / IPv6(src=PEER_IP6, dst=LOCAL_IP6, tc=2, hlim=64) / \
        IPv6ExtHdrHopByHop() / UDP(sport=PEER_SPORT, dport=UDP_PORT) / Raw(cases.write_body(version))
    cases.add("ipv6_extension_header", version, packet, "IP_HEADER", "hop-by-hop extension header before UDP")
    data = bytearray(bytes(frame(version, cases.write_body(version))))
    data[60] ^= 0x04
    cases.add("ipv6_bad_udp_checksum", version, data, "UDP_CSUM", "UDP checksum off by one bit")
    data = bytearray(bytes(frame(version, cases.write_body(version))))
    data[60:62] = b"\0\0"
    cases.add("ipv6_zero_udp_checksum", version, data, "UDP_CSUM", "UDP checksum zero, which IPv6 forbids")
    cases.add("ipv6_bad_dst_ip", version, Ether(src=PEER_MAC, dst=LOCAL_MAC) / IPv6(
        src=PEER_IP6, dst="fd00::c", tc=2, hlim=64) / UDP(sport=PEER_SPORT, dport=UDP_PORT) / Raw(
            cases.write_body(version)), "DST_IP", "IPv6 destination of another station")
    cases.add("ipv6_write_wrap", version, frame(version, cases.write_body(version)), "ADMIT",
              "WRITE whose PSN is past the 2^24 wrap")
    cases.admitted(version)

    with open(os.path.join(HERE, "cases.tsv"), "w") as handle:
        handle.write("# Generated by gen_frames.py. name, IP version, connection index, expected outcome,"
                     " frame bytes, description\n")
        for row in cases.rows:
            handle.write("\t".join(str(field) for field in row) + "\n")

    with open(os.path.join(HERE, "setup.svh"), "w") as handle:
        handle.write("// Generated by gen_frames.py: the setup that the frame cases expect.\n")
        constants = [
            ("CASE_LOCAL_MAC", 48, int(LOCAL_MAC.replace(":", ""), 16)),
            ("CASE_PEER_MAC", 48, int(PEER_MAC.replace(":", ""), 16)),
            ("CASE_LOCAL_IP4", 32, int.from_bytes(bytes(map(int, LOCAL_IP4.split("."))), "big")),
            ("CASE_PEER_IP4", 32, int.from_bytes(bytes(map(int, PEER_IP4.split("."))), "big")),
            ("CASE_LOCAL_IP6", 128, 0xFD00 << 112 | 0xA),
            ("CASE_PEER_IP6", 128, 0xFD00 << 112 | 0xB),
            ("CASE_UDP_PORT", 16, UDP_PORT),
            ("CASE_PEER_SPORT", 16, PEER_SPORT),
            ("CASE_REGION_INDEX", 32, REGION_INDEX),
            ("CASE_REGION_KEY", 32, REGION_KEY),
            ("CASE_REGION_PD", 16, REGION_PD),
            ("CASE_REGION_VA", 64, REGION_VA),
            ("CASE_REGION_LENGTH", 64, REGION_LENGTH),
            ("CASE_RECV_BUFFER_VA", 64, RECV_BUFFER_VA),
            ("CASE_RECV_BUFFER_LENGTH", 32, RECV_BUFFER_LENGTH),
        ]
        for version in (4, 6):
            connection = CONNECTIONS[version]
            constants += [
                (f"CASE_CONN{version}_INDEX", 32, connection["index"]),
                (f"CASE_CONN{version}_LOCAL", 24, connection["local"]),
                (f"CASE_CONN{version}_REMOTE", 24, connection["remote"]),
                (f"CASE_CONN{version}_RECV_PSN", 24, connection["recv_psn"]),
                (f"CASE_CONN{version}_SEND_PSN", 24, connection["send_psn"]),
            ]
        for name, width, value in constants:
            handle.write(f"localparam bit [{width - 1}:0] {name} = {width}'h{value:x};\n")
    print(f"wrote {len(cases.rows)} cases to {HERE}")


if __name__ == "__main__":
    generate()
