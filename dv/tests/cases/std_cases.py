#!/usr/bin/env python3
# =============================================================================
# std_cases.py : Writes the directed case files of std.nwl
# =============================================================================
# Usage: dv/tests/cases/std_cases.py [--table]
# Writes std_*.pkts next to this script. Each packet is built header by
# header, and its expected outcome follows from the headers the program is
# meant to visit, without the C model. --table prints the expectations as C
# rows for the model self-test.

import os
import struct
import sys

from nwl_csum import ones_sum

HERE = os.path.dirname(os.path.abspath(__file__))

# =============================================================================
# Headers, as (type, bytes)
# =============================================================================
MAC_A = bytes.fromhex("020000000001")
MAC_B = bytes.fromhex("020000000002")
IP4_A = bytes([10, 0, 0, 1])
IP4_B = bytes([10, 0, 0, 2])
IP6_A = bytes.fromhex("20010db8000000000000000000000001")
IP6_B = bytes.fromhex("20010db8000000000000000000000002")


def eth(ethertype, dst=MAC_A, src=MAC_B):
    return (0x10, dst + src + struct.pack(">H", ethertype))


def vlan(vid, ethertype, pcp=0):
    return (0x11, struct.pack(">HH", (pcp << 13) | vid, ethertype))


def mpls(label, bottom, tc=0, ttl=64):
    return (0x12, struct.pack(">I", (label << 12) | (tc << 9) | (bottom << 8) | ttl))


def arp(operation=1, hlen=6, plen=4):
    body = struct.pack(">HHBBH", 1, 0x0800, hlen, plen, operation)
    body += bytes((0x40 + i) & 0xFF for i in range(2 * hlen + 2 * plen))
    return (0x13, body)


def ipv4(proto, ihl=5, frag=0, more=0, src=IP4_A, dst=IP4_B, length=100, ident=0x1234,
         csum=None, flip=None):
    """IPv4 header with its checksum, or csum as given. flip inverts one bit,
    numbered from the first bit of the header, after the checksum is set."""
    flags = (more << 13) | frag
    head = struct.pack(">BBHHHBBH", 0x40 | ihl, 0, length, ident, flags, 64, proto, 0)
    head += src + dst
    head += bytes([1] * max(0, 4 * ihl - 20))
    if csum is None:
        csum = 0xFFFF ^ ones_sum(head[:4 * ihl]) if ihl >= 5 else 0
    head = head[:10] + struct.pack(">H", csum) + head[12:]
    if flip is not None:
        head = bytearray(head)
        head[flip // 8] ^= 0x80 >> (flip % 8)
        head = bytes(head)
    return (0x20, head)


def ipv6(next_header, src=IP6_A, dst=IP6_B):
    head = struct.pack(">IHBB", 0x60000000, 64, next_header, 64) + src + dst
    return (0x28, head)


EXT_TYPE = {0: 0x29, 43: 0x2A, 60: 0x2B}


def ext6(code, next_header, length):
    body = bytes([next_header, length]) + bytes([1] * (8 * (length + 1) - 2))
    return (EXT_TYPE[code], body)


def frag6(next_header, offset, more=0):
    return (0x2C, struct.pack(">BBHI", next_header, 0, (offset << 3) | more, 0xCAFE0001))


def ah(next_header, length, spi=0x00001001):
    body = struct.pack(">BBHII", next_header, length, 0, spi, 1)
    return (0x2D, (body + bytes([0xA0] * (4 * length)))[:4 * (length + 2)])


def tcp(sport=0x1000, dport=80, offset=5, flags=0x18):
    head = struct.pack(">HHIIBBHHH", sport, dport, 1, 0, offset << 4, flags, 1000, 0, 0)
    return (0x30, head + bytes([1] * max(0, 4 * offset - 20)))


def udp(dport, sport=0x2000, length=100):
    return (0x31, struct.pack(">HHHH", sport, dport, length, 0))


def icmp(kind=8, code=0):
    return (0x32, struct.pack(">BBHI", kind, code, 0, 0x00010001))


def rtp(version=2, csrc=0, payload_type=96, ssrc=0x11223344):
    head = struct.pack(">BBHII", (version << 6) | csrc, 0x80 | payload_type, 7, 160, ssrc)
    return (0x33, head + b"".join(struct.pack(">I", 0x5000 + i) for i in range(csrc)))


def vxlan(vni):
    return (0x34, struct.pack(">II", 0x08000000, vni << 8))


def raw(data):
    return (None, data)


# =============================================================================
# Cases
# =============================================================================
# A case is (label, note, headers, outcome, length). Headers with a type are
# visited by the program in order; raw bytes are not. The outcome is DONE,
# or (KIND, n) for an exception at the n-th visited header. The packet is
# padded with a count from 0x30 up to the length, or cut to it.
UDP_PLAIN = 53
RTP_LOW = 16384
RTP_HIGH = 32767
VXLAN_PORT = 4789


def vlan_stack(count, last_type):
    tags = []
    for i in range(count):
        tpid = 0x88A8 if i % 2 == 0 else 0x8100
        tags.append(vlan(100 + i, last_type if i == count - 1 else tpid))
    return tags


def mpls_stack(count, bottom=True):
    return [mpls(0x10000 + i, int(bottom and i == count - 1)) for i in range(count)]


L2 = [
    ("E1", "plain Ethernet, IPv4 and TCP", [eth(0x0800), ipv4(6), tcp()], "DONE", 64),
    ("E2", "unknown EtherType", [eth(0x88CC)], "DONE", 64),
    ("E3", "802.1Q tag, IPv4 and UDP", [eth(0x8100), vlan(5, 0x0800), ipv4(17), udp(UDP_PLAIN)],
     "DONE", 64),
    ("E4", "802.1ad and 802.1Q tags, IPv6 and TCP",
     [eth(0x88A8), vlan(300, 0x8100), vlan(4095, 0x86DD), ipv6(6), tcp()], "DONE", 100),
    ("E5", "nine tags, IPv4 and UDP",
     [eth(0x88A8)] + vlan_stack(9, 0x0800) + [ipv4(17), udp(UDP_PLAIN)], "DONE", 100),
    ("E6", "eleven tags",
     [eth(0x8100)] + vlan_stack(11, 0x0800) + [raw(bytes(20))], ("DEPTH", 11), 100),
    ("E7", "tag with an unknown EtherType", [eth(0x8100), vlan(7, 0x9000)], "DONE", 64),
    ("E8", "ARP request", [eth(0x0806), arp(1)], "DONE", 64),
    ("E9", "ARP reply after a tag, hlen and plen 0",
     [eth(0x8100), vlan(8, 0x0806), arp(2, 0, 0)], "DONE", 64),
    ("E10", "ARP header cut at byte 20", [eth(0x0806), arp(1)], ("TRUNCATED", 1), 34),
    ("E11", "Ethernet header cut at byte 10", [eth(0x0800)], ("TRUNCATED", 0), 10),
    ("E12", "Ethernet header alone, unknown EtherType", [eth(0x88CC)], "DONE", 14),
    ("E13", "Ethernet header alone, IPv4 missing", [eth(0x0800), ipv4(6)],
     ("TRUNCATED", 1), 14),
    ("M1", "one label, nibble 4, IPv4 and UDP",
     [eth(0x8847)] + mpls_stack(1) + [ipv4(17), udp(UDP_PLAIN)], "DONE", 80),
    ("M2", "three labels on 0x8848, nibble 6, IPv6 and TCP",
     [eth(0x8848)] + mpls_stack(3) + [ipv6(6), tcp()], "DONE", 120),
    ("M3", "two labels, control word nibble 0",
     [eth(0x8847)] + mpls_stack(2) + [raw(bytes.fromhex("00000001") + bytes(20))], "DONE", 64),
    ("M4", "bottom label, unknown nibble 5",
     [eth(0x8847)] + mpls_stack(1) + [raw(bytes.fromhex("5a5a5a5a"))], "DONE", 64),
    ("M5", "nine tags and 30 labels without bottom of stack",
     [eth(0x88A8)] + vlan_stack(9, 0x8847) + mpls_stack(30, bottom=False), ("DEPTH", 11), 200),
    ("M6", "nine tags and two labels, bottom at step 11 with nibble 4",
     [eth(0x88A8)] + vlan_stack(9, 0x8847) + mpls_stack(2) + [raw(ipv4(6)[1])], ("DEPTH", 11),
     100),
    ("M7", "nine tags and two labels, bottom at step 11 with nibble 0",
     [eth(0x88A8)] + vlan_stack(9, 0x8847) + mpls_stack(2) + [raw(bytes(20))], "DONE", 100),
    ("M8", "bottom label last in the packet, nibble missing",
     [eth(0x8847)] + mpls_stack(2), ("TRUNCATED", 2), 22),
    ("M9", "tags and labels mixed, IPv4 and ICMP",
     [eth(0x88A8), vlan(1, 0x8100), vlan(2, 0x8847)] + mpls_stack(2) + [ipv4(1), icmp()],
     "DONE", 100),
]

L3 = [
    ("I1", "IPv4 IHL 6 and TCP", [eth(0x0800), ipv4(6, ihl=6), tcp()], "DONE", 80),
    ("I2", "IPv4 IHL 15 and UDP", [eth(0x0800), ipv4(17, ihl=15), udp(UDP_PLAIN)], "DONE", 100),
    ("I3", "IPv4 IHL 0", [eth(0x0800), ipv4(6, ihl=0), raw(bytes(40))],
     ("MALFORMED", 1), 64),
    ("I4", "IPv4 IHL 4", [eth(0x0800), ipv4(6, ihl=4), raw(bytes(40))],
     ("MALFORMED", 1), 64),
    ("I5", "IPv4 non-first fragment, TCP not read",
     [eth(0x0800), ipv4(6, frag=185), raw(tcp(offset=0)[1])], "DONE", 64),
    ("I6", "IPv4 first fragment with MF set, TCP read",
     [eth(0x0800), ipv4(6, more=1), tcp()], "DONE", 64),
    ("I7", "IPv4 last fragment at offset 8191 with IHL 4",
     [eth(0x0800), ipv4(6, ihl=4, frag=8191), raw(bytes(40))], ("MALFORMED", 1), 64),
    ("I8", "IPv4 and ICMP echo", [eth(0x0800), ipv4(1), icmp(8)], "DONE", 64),
    ("I9", "AH after IPv4, then TCP", [eth(0x0800), ipv4(51), ah(6, 4), tcp()], "DONE", 100),
    ("I10", "AH after IPv4, then ICMP, which the IPv6 next header table ends",
     [eth(0x0800), ipv4(51), ah(1, 1), raw(icmp()[1])], "DONE", 80),
    ("I11", "IPv4 carrying GRE", [eth(0x0800), ipv4(47)], "DONE", 64),
    ("I12", "IPv4 IHL 15 cut inside the options",
     [eth(0x0800), ipv4(6, ihl=15)], ("TRUNCATED", 1), 60),
    ("V1", "IPv6 and UDP", [eth(0x86DD), ipv6(17), udp(UDP_PLAIN)], "DONE", 80),
    ("V2", "Hop-by-Hop length 0 and TCP", [eth(0x86DD), ipv6(0), ext6(0, 6, 0), tcp()], "DONE",
     100),
    ("V3", "Routing length 2 and UDP", [eth(0x86DD), ipv6(43), ext6(43, 17, 2), udp(UDP_PLAIN)],
     "DONE", 100),
    ("V4", "Destination length 1 and ICMPv6",
     [eth(0x86DD), ipv6(60), ext6(60, 58, 1), icmp(128)], "DONE", 100),
    ("V5", "Fragment at offset 0 and UDP", [eth(0x86DD), ipv6(44), frag6(17, 0, 1),
                                            udp(UDP_PLAIN)], "DONE", 100),
    ("V6", "Fragment at offset 100, TCP not read",
     [eth(0x86DD), ipv6(44), frag6(6, 100), raw(tcp(offset=0)[1])], "DONE", 100),
    ("V7", "AH length 4 and TCP", [eth(0x86DD), ipv6(51), ah(6, 4), tcp()], "DONE", 128),
    ("V8", "Hop-by-Hop, Routing, Destination, Fragment, AH and TCP",
     [eth(0x86DD), ipv6(0), ext6(0, 43, 0), ext6(43, 60, 0), ext6(60, 44, 0), frag6(51, 0),
      ah(6, 1), tcp()], "DONE", 200),
    ("V9", "no next header", [eth(0x86DD), ipv6(59)], "DONE", 64),
    ("V10", "ICMPv6 echo", [eth(0x86DD), ipv6(58), icmp(128)], "DONE", 70),
    ("V11", "Destination length 255 in a short packet",
     [eth(0x86DD), ipv6(60), ext6(60, 6, 255)], ("TRUNCATED", 2), 100),
    ("V12", "Hop-by-Hop length 15, next header past the window",
     [eth(0x86DD), ipv6(0), ext6(0, 6, 15), tcp()], ("WINDOW", 3), 250),
    ("V13", "two Destination headers and a Fragment with offset",
     [eth(0x8100), vlan(3, 0x86DD), ipv6(60), ext6(60, 60, 0), ext6(60, 44, 0), frag6(17, 1)],
     "DONE", 120),
    ("V14", "Routing header cut inside",
     [eth(0x86DD), ipv6(43), ext6(43, 6, 3)], ("TRUNCATED", 2), 80),
]

L4 = [
    ("T1", "TCP data offset 15", [eth(0x0800), ipv4(6), tcp(offset=15)], "DONE", 160),
    ("T2", "TCP data offset 4", [eth(0x0800), ipv4(6), tcp(offset=4)],
     ("MALFORMED", 2), 80),
    ("T3", "TCP data offset 0", [eth(0x86DD), ipv6(6), tcp(offset=0)],
     ("MALFORMED", 2), 100),
    ("T4", "TCP ends at the packet end", [eth(0x0800), ipv4(6), tcp()], "DONE", 54),
    ("T5", "TCP data offset 8 cut inside the options",
     [eth(0x0800), ipv4(6), tcp(offset=8)], ("TRUNCATED", 2), 60),
    ("T6", "UDP cut at 6 bytes", [eth(0x0800), ipv4(17), udp(UDP_PLAIN)],
     ("TRUNCATED", 2), 40),
    ("R1", "RTP at the low port, CC 0", [eth(0x0800), ipv4(17), udp(RTP_LOW), rtp()], "DONE",
     80),
    ("R2", "RTP at the high port, CC 3", [eth(0x0800), ipv4(17), udp(RTP_HIGH), rtp(csrc=3)],
     "DONE", 100),
    ("R3", "port one above the range", [eth(0x0800), ipv4(17), udp(RTP_HIGH + 1), raw(rtp()[1])],
     "DONE", 80),
    ("R4", "port one below the range", [eth(0x0800), ipv4(17), udp(RTP_LOW - 1), raw(rtp()[1])],
     "DONE", 80),
    ("R5", "RTP version 1", [eth(0x0800), ipv4(17), udp(20000), rtp(version=1)],
     ("UNKNOWN", 3), 80),
    ("R6", "RTP version 3", [eth(0x0800), ipv4(17), udp(20002), rtp(version=3)],
     ("UNKNOWN", 3), 80),
    ("R7", "RTP CC 15 over IPv6, ends past the window", [eth(0x86DD), ipv6(17), udp(30000),
                                                         rtp(csrc=15)], "DONE", 200),
    ("R8", "RTP cut inside the fixed header",
     [eth(0x0800), ipv4(17), udp(RTP_LOW), rtp()], ("TRUNCATED", 3), 50),
    ("R9", "RTP CC 2 cut inside the CSRC list",
     [eth(0x0800), ipv4(17), udp(RTP_LOW), rtp(csrc=2)], ("TRUNCATED", 3), 58),
    ("X1", "VXLAN, inner tag, IPv4 and TCP",
     [eth(0x0800), ipv4(17), udp(VXLAN_PORT), vxlan(0xABCDEF),
      eth(0x8100, bytes.fromhex("021122334455"), bytes.fromhex("026677889900")),
      vlan(42, 0x0800), ipv4(6, src=bytes([192, 168, 0, 1]), dst=bytes([192, 168, 0, 2])),
      tcp(0x3000, 443)], "DONE", 140),
    ("X2", "VXLAN over IPv6, inner IPv6 and UDP",
     [eth(0x86DD), ipv6(17), udp(VXLAN_PORT), vxlan(0x000123), eth(0x86DD), ipv6(17),
      udp(UDP_PLAIN)], "DONE", 160),
    ("X3", "VXLAN, inner ARP", [eth(0x0800), ipv4(17), udp(VXLAN_PORT), vxlan(5), eth(0x0806),
                                arp(2)], "DONE", 100),
    ("X4", "VXLAN in VXLAN, third tag at step 11",
     [eth(0x0800), ipv4(17), udp(VXLAN_PORT), vxlan(1), eth(0x0800), ipv4(17), udp(VXLAN_PORT),
      vxlan(2), eth(0x8100), vlan(1, 0x8100), vlan(2, 0x8100), vlan(3, 0x9000)], "DONE", 140),
    ("X5", "VXLAN with an inner stack one header too deep",
     [eth(0x0800), ipv4(17), udp(VXLAN_PORT), vxlan(3), eth(0x8100), vlan(1, 0x8100),
      vlan(2, 0x8100), vlan(3, 0x88A8), vlan(4, 0x0800), ipv4(51), ah(51, 0), ah(6, 0),
      raw(tcp()[1])], ("DEPTH", 11), 180),
    ("X6", "VXLAN with an inner stack that ends at step 11",
     [eth(0x0800), ipv4(17), udp(VXLAN_PORT), vxlan(3), eth(0x8100), vlan(1, 0x8100),
      vlan(2, 0x8100), vlan(3, 0x88A8), vlan(4, 0x0800), ipv4(51), ah(6, 0), tcp()], "DONE",
     180),
    ("X7", "MPLS, IPv4, VXLAN, inner RTP",
     [eth(0x8847)] + mpls_stack(1) + [ipv4(17), udp(VXLAN_PORT), vxlan(7), eth(0x0800),
                                      ipv4(17), udp(25000), rtp(csrc=1)], "DONE", 160),
]

EDGE = [
    ("W1", "TCP at 118, data offset at byte 130",
     [eth(0x86DD), ipv6(0), ext6(0, 6, 7), tcp()], ("WINDOW", 3), 200),
    ("W2", "as W1 in a short packet",
     [eth(0x86DD), ipv6(0), ext6(0, 6, 7), tcp()], ("TRUNCATED", 3), 128),
    ("W3", "as W1, one byte past the window",
     [eth(0x86DD), ipv6(0), ext6(0, 6, 7), tcp()], ("WINDOW", 3), 129),
    ("W4", "inner TCP at 128",
     [eth(0x0800), ipv4(17), udp(VXLAN_PORT), vxlan(9), eth(0x86DD), ipv6(0), ext6(0, 6, 2),
      tcp()], ("WINDOW", 7), 200),
    ("W5", "inner TCP from 108 to 128",
     [eth(0x0800), ipv4(17), udp(VXLAN_PORT), vxlan(9), eth(0x8100), vlan(1, 0x86DD), ipv6(6),
      tcp()], "DONE", 200),
    ("W6", "TCP at 118 after AH",
     [eth(0x86DD), ipv6(60), ext6(60, 51, 4), ah(6, 4), tcp()], ("WINDOW", 4), 200),
    ("W7", "inner IPv4 at 112, destination past the window",
     [eth(0x0800), ipv4(17, ihl=15), udp(VXLAN_PORT), vxlan(9), eth(0x8100), vlan(1, 0x8100),
      vlan(2, 0x0800), ipv4(6)], ("WINDOW", 7), 200),
    ("W8", "RTP at 82, CC 15, size past the window",
     [eth(0x0800), ipv4(17, ihl=15), udp(RTP_LOW), rtp(csrc=15)], "DONE", 200),
    ("W9", "AH at 74 with length 255, end past the packet end",
     [eth(0x0800), ipv4(51, ihl=15), ah(59, 255)], "DONE", 1100),
    ("W10", "inner bottom label at 124, nibble at 128",
     [eth(0x0800), ipv4(17, ihl=15), udp(VXLAN_PORT), vxlan(9), eth(0x8847)] + mpls_stack(6) +
     [raw(ipv4(6)[1])], ("WINDOW", 6), 200),
    ("W11", "as W10 in a short packet",
     [eth(0x0800), ipv4(17, ihl=15), udp(VXLAN_PORT), vxlan(9), eth(0x8847)] + mpls_stack(6),
     ("TRUNCATED", 6), 128),
]

# Header checksum. An IPv4 header whose other words sum to 0xFFFF has the
# checksum 0x0000, and 0xFFFF passes as well.
NEG_ZERO_IDENT = 0xFFFF ^ ones_sum(ipv4(6, ident=0, csum=0)[1])

CSUM = [
    ("K1", "valid checksum, IPv4 and TCP", [eth(0x0800), ipv4(6), tcp()], "DONE", 64),
    ("K2", "checksum field bit 0 inverted", [eth(0x0800), ipv4(6, flip=95), tcp()],
     ("CHECKSUM", 1), 64),
    ("K3", "source address bit 7 inverted", [eth(0x0800), ipv4(6, flip=96), tcp()],
     ("CHECKSUM", 1), 64),
    ("K4", "zero checksum field", [eth(0x0800), ipv4(6, csum=0), tcp()], ("CHECKSUM", 1), 64),
    ("K5", "IHL 15, 60-byte header with options",
     [eth(0x0800), ipv4(17, ihl=15), udp(UDP_PLAIN)], "DONE", 100),
    ("K6", "IHL 15, last option byte bit 0 inverted",
     [eth(0x0800), ipv4(17, ihl=15, flip=479), udp(UDP_PLAIN)], ("CHECKSUM", 1), 100),
    ("K7", "VXLAN, inner IPv4 and TCP, both valid",
     [eth(0x0800), ipv4(17), udp(VXLAN_PORT), vxlan(0x10), eth(0x0800), ipv4(6), tcp()],
     "DONE", 120),
    ("K8", "VXLAN, inner checksum wrong",
     [eth(0x0800), ipv4(17), udp(VXLAN_PORT), vxlan(0x11), eth(0x0800),
      ipv4(6, csum=0x1234), tcp()], ("CHECKSUM", 5), 120),
    ("K9", "VXLAN, outer checksum wrong",
     [eth(0x0800), ipv4(17, flip=100), udp(VXLAN_PORT), vxlan(0x12), eth(0x0800), ipv4(6),
      tcp()], ("CHECKSUM", 1), 120),
    ("K10", "checksum 0x0000 where the other words sum to 0xFFFF",
     [eth(0x0800), ipv4(6, ident=NEG_ZERO_IDENT), tcp()], "DONE", 64),
    ("K11", "checksum 0xFFFF where the other words sum to 0xFFFF",
     [eth(0x0800), ipv4(6, ident=NEG_ZERO_IDENT, csum=0xFFFF), tcp()], "DONE", 64),
    ("K12", "all-zero IPv4 header, IHL 0", [eth(0x0800), (0x20, bytes(20))],
     ("MALFORMED", 1), 64),
    ("K13", "IHL 4 and a wrong checksum", [eth(0x0800), ipv4(6, ihl=4, csum=0x5555),
                                           raw(bytes(40))], ("MALFORMED", 1), 64),
    ("K14", "non-first fragment with a wrong checksum",
     [eth(0x0800), ipv4(6, frag=100, flip=120)], ("CHECKSUM", 1), 64),
    ("K15", "inner IHL 7 at 104, checksum range past the window",
     [eth(0x0800), ipv4(17, ihl=15), udp(VXLAN_PORT), vxlan(9), eth(0x0800), ipv4(6, ihl=7),
      tcp()], ("WINDOW", 5), 200),
    ("K16", "as K15 in a short packet",
     [eth(0x0800), ipv4(17, ihl=15), udp(VXLAN_PORT), vxlan(9), eth(0x0800), ipv4(6, ihl=7)],
     ("TRUNCATED", 5), 128),
    ("K17", "inner IHL 6 at 104, checksum range ends at byte 127",
     [eth(0x0800), ipv4(17, ihl=15), udp(VXLAN_PORT), vxlan(9), eth(0x0800), ipv4(17, ihl=6),
      udp(UDP_PLAIN)], ("WINDOW", 6), 200),
    ("K18", "IPv4 cut inside the checksum range",
     [eth(0x0800), ipv4(6, ihl=6)], ("TRUNCATED", 1), 36),
]


LABEL_RUN = 15


def group_labels(visited):
    """One MPLS step takes the labels above the first bottom label, at most
    LABEL_RUN of them, and the bottom label is a step of its own
    (Programming Reference, section 7.5). A stack without a bottom label
    goes in runs of LABEL_RUN. Labels carry their S bit as a fourth item."""
    steps = []
    run = []

    def close():
        while run:
            bottom = run[-1][3]
            above = run[:-1] if bottom else run
            part = above[:LABEL_RUN] if above else run[:1]
            steps.append((0x12, part[0][1], 4 * len(part)))
            del run[:len(part)]

    for entry in visited:
        if entry[0] == 0x12:
            run.append(entry)
            if entry[3]:
                close()
        else:
            close()
            steps.append(entry)
    close()
    return steps


def build(headers, length):
    data = b""
    visited = []
    for kind, body in headers:
        if kind == 0x12:
            visited.append((kind, len(data), len(body), body[2] & 1))
        elif kind is not None:
            visited.append((kind, len(data), len(body)))
        data += body
    pad = bytes((0x30 + i) & 0xFF for i in range(max(0, length - len(data))))
    return (data + pad)[:length], group_labels(visited)


def outcome(label, visited, expect, length):
    if expect == "DONE":
        last_type, last_offset, last_size = visited[-1]
        end = min(last_offset + last_size, 65535)
        if len(visited) > 12:
            raise SystemExit(f"{label}: more than twelve headers")
        return ("NWL_EXC_NONE", 0, 0, 0, end, len(visited))
    kind, step = expect
    if step >= len(visited):
        raise SystemExit(f"{label}: exception past the last header")
    head_type, head_offset, _ = visited[step]
    return ("NWL_EXC_" + kind, step, head_type, min(head_offset, 255), head_offset, step)


FILES = [("std_l2.pkts", "Ethernet, VLAN, MPLS and ARP", L2),
         ("std_l3.pkts", "IPv4, IPv6 and extension headers", L3),
         ("std_l4.pkts", "TCP, UDP, RTP and VXLAN", L4),
         ("std_edge.pkts", "window end and packet end", EDGE),
         ("std_csum.pkts", "IPv4 header checksum", CSUM)]


def main():
    rows = {}
    for name, title, cases in FILES:
        lines = ["# " + "=" * 77,
                 f"# {name} : Packets for std.nwl, {title}",
                 "# " + "=" * 77,
                 "# Written by std_cases.py, which also gives the expected outcomes.",
                 "# Bytes after the headers count up from 0x30.",
                 ""]
        rows[name] = []
        index = 0
        for label, note, headers, expect, length in cases:
            data, visited = build(headers, length)
            result = outcome(label, visited, expect, length)
            kind = result[0][len("NWL_EXC_"):]
            if kind == "NONE":
                text = f"DONE, end {result[4]}"
            else:
                text = f"{kind} at step {result[1]} offset {result[3]}"
            lines.append(f"# {label} {note}, {length} bytes, {text}")
            lines.append(f"{index % 8} {data.hex()}")
            lines.append("")
            rows[name].append((label, result, visited))
            index += 1
        with open(os.path.join(HERE, name), "w") as handle:
            handle.write("\n".join(lines))
    if "--table" in sys.argv:
        for name, _, _ in FILES:
            print(f"/* {name} */")
            for label, result, visited in rows[name]:
                kind, step, head_type, offset, end, count = result
                print(f'  {{ "{label}", {kind}, {step}, 0x{head_type:02x}, {offset}, {end}, '
                      f'{count} }},')
                print("  /* map " + " ".join(f"{t:02x}@{o}" for t, o, _ in visited[:count]) +
                      " */")


if __name__ == "__main__":
    main()
