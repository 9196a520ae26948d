#!/usr/bin/env python3
# =============================================================================
# gen_mix.py : Mixed Scapy packets for the standard program
# =============================================================================
"""Usage: gen_mix.py OUTDIR

Writes std.pcap, std.offsets and std.endings for dv/tests/cases/std.nwl,
csum.pcap, csum.offsets and csum.endings, a set of IPv4 headers with valid and
wrong checksums for the same program, mpls.* with label stacks of 1 to 40
labels, and mpls64.* and mpls65.*, label stacks in frames of 64 and 65 bytes
for the line-rate tests. Each offsets line is '<port> <count>
<type>:<offset> ... [csum:<offset>:ok|bad ...]' for one packet of the pcap, in
order, taken from Scapy's dissection of the pcap as read back and cut where
the program raises an exception or ends. A csum item gives Scapy's verdict on
the checksum of each IPv4 header that the program checks, at its header
offset. Each endings line names the exception that ends the parse of that
packet, or NONE.
"""

import os
import sys

from scapy.all import (ARP, ICMP, IP, TCP, UDP, Dot1AD, Dot1Q, Ether, IPOption_NOP,
                       IPOption_Router_Alert, IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrFragment,
                       IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, PadN, Raw, bind_bottom_up,
                       bind_layers, rdpcap, split_layers, wrpcap)
from scapy.contrib.mpls import MPLS
from scapy.layers.inet6 import ICMPv6EchoRequest, ICMPv6ND_NS, ICMPv6Unknown
from scapy.layers.ipsec import AH
from scapy.layers.rtp import RTP
from scapy.layers.vxlan import VXLAN
from scapy.utils import checksum

from nwl_fields import FieldRandom

SEED = 20260108
CSUM_SEED = 20260121
CSUM_PACKETS = 800
STACK_SEED = 20261223
STACK_DEPTH_MAX = 40
STACK_ROUNDS = 3
LINE_SEED = 20261224
LINE_PACKETS = 4000
PACKETS = 2400
WINDOW = 128
STEPS = 12
PORTS = 8
MIN_FRAME = 64
MAX_FRAME = 1518
RTP_FIRST = 16384
RTP_LAST = 32767
VXLAN_PORT = 4789

# =============================================================================
# Scapy bindings for the program's next-header rules
# =============================================================================
class PortRange:
    """Compares equal to every port of a range."""

    def __init__(self, first, last):
        self.first = first
        self.last = last

    def __eq__(self, port):
        return isinstance(port, int) and self.first <= port <= self.last

    __hash__ = None


# Scapy matches a binding by comparing its value with the field, so one
# binding with a range value covers every RTP port. It binds the dissection
# only, as packets are built with explicit ports.
for lower in (Ether, Dot1Q, Dot1AD):
    bind_layers(lower, MPLS, type=0x8848)
bind_bottom_up(UDP, RTP, dport=PortRange(RTP_FIRST, RTP_LAST))

# AH carries IPv6 next-header values after IPv4 too. Scapy binds value 0 to
# IPv4, where the program reads a Hop-by-Hop header, so that binding goes.
split_layers(AH, IP, nh=0)
for value, upper in ((0, IPv6ExtHdrHopByHop), (43, IPv6ExtHdrRouting), (60, IPv6ExtHdrDestOpt),
                     (44, IPv6ExtHdrFragment), (51, AH), (6, TCP), (17, UDP),
                     (58, ICMPv6Unknown)):
    bind_layers(AH, upper, nh=value)

# =============================================================================
# Standard program headers
# =============================================================================
# Header: (type, touch, reach, least legal size). Touch is one past the last
# byte read by any field or copy of the word, look-ahead included, and reach
# leaves the look-ahead out (Programming Reference, section 2.2). Both follow
# the words of std.nwl.
HEADERS = {
    "ether":   (0x10, 14, 14, 14),
    "vlan":    (0x11, 4, 4, 4),
    "mpls":    (0x12, 5, 3, 4),
    "arp":     (0x13, 8, 8, 8),
    "ipv4":    (0x20, 20, 20, 20),
    "ipv6":    (0x28, 40, 40, 40),
    "hop":     (0x29, 2, 2, 8),
    "routing": (0x2A, 2, 2, 8),
    "dest":    (0x2B, 2, 2, 8),
    "frag":    (0x2C, 4, 4, 8),
    "ah":      (0x2D, 8, 8, 8),
    "tcp":     (0x30, 20, 20, 20),
    "udp":     (0x31, 4, 4, 8),
    "icmp":    (0x32, 2, 2, 8),
    "rtp":     (0x33, 12, 12, 12),
    "vxlan":   (0x34, 7, 7, 8),
}

SCAPY_CLASSES = {
    "ether": (Ether,), "vlan": (Dot1Q, Dot1AD), "mpls": (MPLS,), "arp": (ARP,), "ipv4": (IP,),
    "ipv6": (IPv6,), "hop": (IPv6ExtHdrHopByHop,), "routing": (IPv6ExtHdrRouting,),
    "dest": (IPv6ExtHdrDestOpt,), "frag": (IPv6ExtHdrFragment,), "ah": (AH,), "tcp": (TCP,),
    "udp": (UDP,), "icmp": (ICMP,), "rtp": (RTP,), "vxlan": (VXLAN,),
}

ETHERTYPES = {0x8100: "vlan", 0x88A8: "vlan", 0x8847: "mpls", 0x8848: "mpls",
              0x0800: "ipv4", 0x86DD: "ipv6", 0x0806: "arp"}
# Scapy dissects further after some values that end the program's parse,
# such as 4 (IPv4 in IPv6), 50 (ESP) and UDP port 4790 (VXLAN-GPE). The map
# follows the program there and stops.
NEXT_HEADERS = {0: "hop", 43: "routing", 60: "dest", 44: "frag", 51: "ah", 6: "tcp",
                17: "udp", 58: "icmp"}
IPV4_PROTOCOLS = {6: "tcp", 17: "udp", 1: "icmp", 51: "ah"}

# One MPLS step takes the labels above the first bottom label, at most
# LABEL_RUN of them, or the bottom label alone when it comes first
# (Programming Reference, section 7.5)
LABEL_BYTES = 4
LABEL_RUN = 15

# Words with csum_en set. The range is the header, at most 64 bytes.
CHECKSUMMED = {"ipv4"}
REGION = 64

DONE = "done"
REJECT = "reject"


def label_run(layers, offset, raw, winlen):
    """Labels that an MPLS step at offset takes when its first label is not
    the bottom label. The S bit of each later label comes from Scapy's label
    layer, or from the bytes of a label that the packet cuts, which Scapy
    leaves as Raw. An S bit that is not received reads as zero."""
    labels = {at: layer for layer, at in layers if type(layer) is MPLS}
    for count in range(1, LABEL_RUN):
        position = offset + LABEL_BYTES * count
        if position + 2 >= winlen:
            return LABEL_RUN
        if position in labels:
            bottom = labels[position].s
        else:
            bottom = raw[position + 2] & 1
        if bottom:
            return count
    return LABEL_RUN


def step_rule(header, layer, data, labels=1):
    """(size, next) of one header under the program's rules, next being a
    header name, DONE or REJECT. data holds the header's own bytes, and
    labels the labels an MPLS step takes above the bottom label."""
    if header in ("ether", "vlan"):
        return HEADERS[header][3], ETHERTYPES.get(layer.type, DONE)
    if header == "mpls":
        if not layer.s:
            return LABEL_BYTES * labels, "mpls"
        nibble = data[4] >> 4 if len(data) > 4 else 0
        return 4, {4: "ipv4", 6: "ipv6"}.get(nibble, DONE)
    if header == "arp":
        return 8 + 2 * layer.hwlen + 2 * layer.plen, DONE
    if header == "ipv4":
        if layer.frag != 0:
            return 4 * layer.ihl, DONE
        return 4 * layer.ihl, IPV4_PROTOCOLS.get(layer.proto, DONE)
    if header == "ipv6":
        return 40, NEXT_HEADERS.get(layer.nh, DONE)
    if header in ("hop", "routing", "dest"):
        return 8 * (layer.len + 1), NEXT_HEADERS.get(layer.nh, DONE)
    if header == "frag":
        return 8, DONE if layer.offset != 0 else NEXT_HEADERS.get(layer.nh, DONE)
    if header == "ah":
        return 4 * (layer.payloadlen + 2), NEXT_HEADERS.get(layer.nh, DONE)
    if header == "tcp":
        return 4 * layer.dataofs, DONE
    if header == "udp":
        if RTP_FIRST <= layer.dport <= RTP_LAST:
            return 8, "rtp"
        return 8, "vxlan" if layer.dport == VXLAN_PORT else DONE
    if header == "icmp":
        return 8, DONE
    if header == "rtp":
        return 12 + 4 * layer.numsync, DONE if layer.version == 2 else REJECT
    return 8, "ether"


def raw_size(header, data):
    """Size of a header from its own bytes, for headers that Scapy left as
    Raw. None when the length field is past the end."""
    length_byte = {"arp": 5, "ipv4": 0, "hop": 1, "routing": 1, "dest": 1, "ah": 1, "tcp": 12,
                   "rtp": 0}
    if header not in length_byte:
        return HEADERS[header][3]
    if len(data) <= length_byte[header]:
        return None
    if header == "arp":
        return 8 + 2 * data[4] + 2 * data[5]
    if header == "ipv4":
        return 4 * (data[0] & 15)
    if header == "ah":
        return 4 * (data[1] + 2)
    if header == "tcp":
        return 4 * (data[12] >> 4)
    if header == "rtp":
        return 12 + 4 * (data[0] & 15)
    return 8 * (data[1] + 1)


def scapy_layers(packet):
    """(layer, offset) pairs of Scapy's dissection."""
    layers = []
    offset = 0
    layer = packet
    while layer:
        layers.append((layer, offset))
        offset += len(layer) - len(layer.payload)
        layer = layer.payload
    return layers


class Disagreement(Exception):
    pass


def expected_map(packet, raw):
    """Header map that the program must produce, as (type, offset) pairs,
    the way the parse ends, the header it ends on and the checksum verdicts
    as (offset, passed) pairs."""
    length = len(raw)
    long_packet = length > WINDOW
    winlen = min(length, WINDOW)
    layers = scapy_layers(packet)
    at = 0
    header = "ether"
    offset = 0
    entries = []
    verdicts = []

    for step in range(STEPS):
        code, touch, reach, _ = HEADERS[header]
        while at < len(layers) and layers[at][1] < offset:
            at += 1
        layer = layers[at][0] if at < len(layers) and layers[at][1] == offset else None
        name = type(layer).__name__ if layer is not None else "none"
        if long_packet and (offset > WINDOW - 1 or offset + touch > WINDOW):
            return entries, "WINDOW", header, verdicts

        # Scapy stops short of a header that the packet cuts, and the program
        # must then raise TRUNCATED or MALFORMED on it. ICMPv6 comes out of
        # Scapy as one class per message type, or as Raw when shorter than the
        # message, and ICMP messages such as timestamps are longer than 8
        # bytes in Scapy. The program reads one 8-byte header, type 0x32, for
        # all of them.
        if header == "icmp":
            known = name.startswith("ICMP") or name in ("Raw", "none")
        else:
            known = type(layer) in SCAPY_CLASSES[header]
        if not known:
            size = raw_size(header, raw[offset:winlen])
            if not long_packet and (size is None or offset + max(touch, size) > winlen):
                return entries, "TRUNCATED", header, verdicts
            if size is not None and size < reach:
                return entries, "MALFORMED", header, verdicts
            # Scapy drops a whole layer into Raw when guessing the next layer
            # fails, as IPv6 does on a routing header cut after two bytes.
            # The header is then dissected by Scapy on its own.
            layer = SCAPY_CLASSES[header][0](raw[offset:offset + size])
            if header == "icmp" or type(layer) not in SCAPY_CLASSES[header]:
                raise Disagreement("step %d: program reads %s at %d, Scapy has %s"
                                   % (step, header, offset, name))

        labels = 1
        if header == "mpls" and not layer.s:
            labels = label_run(layers, offset, raw, winlen)
        size, following = step_rule(header, layer, raw[offset:offset + 64], labels)
        if not long_packet and (offset + touch > winlen or offset + size > winlen):
            return entries, "TRUNCATED", header, verdicts
        if long_packet and header in CHECKSUMMED and offset + min(size, REGION) > WINDOW:
            return entries, "WINDOW", header, verdicts
        if following == REJECT:
            return entries, "UNKNOWN", header, verdicts
        if size < reach:
            return entries, "MALFORMED", header, verdicts
        if following != DONE and size == 0:
            return entries, "NO_PROGRESS", header, verdicts
        if header in CHECKSUMMED:
            # Scapy's own checksum routine gives 0 over a header that passes
            passed = size <= REGION and checksum(raw[offset:offset + size]) == 0
            verdicts.append((offset, passed))
            if not passed:
                return entries, "CHECKSUM", header, verdicts
        if following != DONE and step == STEPS - 1:
            return entries, "DEPTH", header, verdicts
        entries.append((code, offset))
        if following == DONE:
            return entries, "NONE", header, verdicts
        header = following
        offset += size
    raise Disagreement("parse runs past step %d" % (STEPS - 1))


# =============================================================================
# Random headers
# =============================================================================
rng = FieldRandom(SEED)


def random_bytes(count):
    return bytes(rng.randrange(256) for _ in range(count))


def small_length(most, rare):
    """Mostly short lengths, now and then a long one."""
    return rng.randint(0, most) if rng.random() < 0.85 else rng.randint(0, rare)


def link(ethertype, tags=None):
    """Ethernet and a VLAN stack, the last type field set to ethertype."""
    if tags is None:
        tags = rng.choice([0, 0, 0, 1, 1, 2, 3]) if rng.random() < 0.8 else rng.randint(4, 12)
    layers = [Ether(src=rng.mac(), dst=rng.mac())]
    for _ in range(tags):
        tag = rng.choice([Dot1Q, Dot1AD])
        layers.append(tag(prio=rng.randrange(8), id=rng.randrange(2), vlan=rng.randrange(4096)))
    for layer, upper in zip(layers, layers[1:]):
        layer.type = 0x88A8 if isinstance(upper, Dot1AD) else 0x8100
    layers[-1].type = ethertype
    packet = layers[0]
    for layer in layers[1:]:
        packet = packet / layer
    return packet


def tcp():
    ports = dict(sport=rng.randrange(65536), dport=rng.randrange(65536))
    if rng.random() < 0.1:
        return TCP(dataofs=rng.randint(0, 4), **ports)
    words = rng.randint(5, 15) if rng.random() < 0.5 else rng.randint(5, 8)
    room = 4 * (words - 5)
    sizes = {"NOP": 1, "MSS": 4, "WScale": 3, "SAckOK": 2, "Timestamp": 10}
    options = []
    while room > 0:
        name = rng.choice(list(sizes))
        if sizes[name] > room:
            name = "NOP"
        value = {"NOP": None, "MSS": rng.randrange(65536), "WScale": rng.randrange(15),
                 "SAckOK": b"", "Timestamp": (rng.getrandbits(32), rng.getrandbits(32))}[name]
        options.append((name, value))
        room -= sizes[name]
    return TCP(seq=rng.getrandbits(32), flags=rng.choice(["S", "A", "PA", "FA", "R"]),
               dataofs=words, options=options, **ports)


def rtp():
    count = rng.randint(0, 15) if rng.random() < 0.5 else rng.randint(0, 2)
    version = 2 if rng.random() < 0.85 else rng.choice([0, 1, 3])
    return RTP(version=version, padding=rng.randrange(2), marker=rng.randrange(2),
               payload_type=rng.randrange(128), sequence=rng.randrange(65536),
               timestamp=rng.getrandbits(32), sourcesync=rng.getrandbits(32),
               sync=[rng.getrandbits(32) for _ in range(count)])


def udp(depth):
    """UDP and what it carries: RTP, VXLAN or an unparsed payload."""
    # Scapy binds some source ports ahead of the destination ports, so the
    # source port is drawn from the dynamic range, where it binds none
    sport = rng.randrange(49152, 65536)
    choice = rng.random()
    if choice < 0.35:
        return UDP(sport=sport, dport=rng.randint(RTP_FIRST, RTP_LAST)) / rtp()
    if choice < 0.55 and depth < 2:
        # Flag bits 2 and 7 would change Scapy's VXLAN layout
        vxlan = VXLAN(flags=0x08 | (rng.randrange(256) & 0x73), vni=rng.randrange(1 << 24))
        return UDP(sport=sport, dport=VXLAN_PORT) / vxlan / frame(depth + 1)
    while True:
        dport = rng.randrange(65536)
        if dport != VXLAN_PORT and not RTP_FIRST <= dport <= RTP_LAST:
            return UDP(sport=sport, dport=dport) / Raw(random_bytes(rng.randint(0, 16)))


def icmp4():
    # Scapy fills timestamps from the clock unless they are given
    kind = rng.choice([0, 8, 3, 11, 13, 5])
    stamps = dict(ts_ori=rng.getrandbits(32), ts_rx=rng.getrandbits(32), ts_tx=rng.getrandbits(32))
    return ICMP(type=kind, code=rng.randrange(4), **stamps) / Raw(random_bytes(rng.randint(0, 12)))


def icmp6():
    choice = rng.random()
    if choice < 0.4:
        return ICMPv6EchoRequest(id=rng.randrange(65536), seq=rng.randrange(65536))
    if choice < 0.6:
        return ICMPv6ND_NS(tgt=rng.ip6())
    return ICMPv6Unknown(type=rng.choice([1, 2, 3, 4, 129, 200]), code=rng.randrange(4),
                         msgbody=random_bytes(rng.randint(0, 8)))


def upper(kind, depth, version):
    """The header after IPv4, IPv6, an extension header or AH."""
    if kind == "tcp":
        return tcp() / Raw(random_bytes(rng.randint(0, 16)))
    if kind == "udp":
        return udp(depth)
    if kind == "icmp":
        return icmp4() if version == 4 else icmp6()
    return Raw(random_bytes(rng.randint(0, 40)))


def ah(next_header, payload):
    words = rng.randint(1, 6) if rng.random() < 0.9 else rng.randint(7, 40)
    return AH(nh=next_header, payloadlen=words, spi=rng.getrandbits(32), seq=rng.getrandbits(32),
              icv=random_bytes(4 * (words - 1))) / payload


def ip_options(ihl):
    options = []
    room = 4 * (ihl - 5)
    while room > 0:
        if room >= 4 and rng.random() < 0.3:
            options.append(IPOption_Router_Alert())
            room -= 4
        else:
            options.append(IPOption_NOP())
            room -= 1
    return options


def ipv4(depth):
    fragment = rng.random()
    flags = 0
    offset = 0
    if fragment < 0.1:
        flags, offset = 1, 0
    elif fragment < 0.2:
        flags, offset = rng.randrange(2), rng.randint(1, 8191)
    if rng.random() < 0.1:
        ihl = rng.randint(0, 4)
    else:
        ihl = rng.randint(5, 15) if rng.random() < 0.5 else rng.randint(5, 7)
    kind = rng.choice(["tcp", "tcp", "udp", "udp", "icmp", "ah", "other"])
    protocol = {"tcp": 6, "udp": 17, "icmp": 1, "ah": 51}.get(kind, rng.choice([4, 47, 89, 132]))
    header = IP(ihl=ihl, flags=flags, frag=offset, ttl=rng.randrange(1, 256), proto=protocol,
                src=rng.ip4(), dst=rng.ip4(), options=ip_options(ihl))
    if kind == "ah":
        inner = rng.choice(["tcp", "udp", "icmp", "other"])
        value = {"tcp": 6, "udp": 17, "icmp": 1}.get(inner, 59)
        return header / ah(value, upper(inner, depth, 4))
    return header / upper(kind, depth, 4)


EXTENSIONS = {"hop": 0, "routing": 43, "dest": 60, "frag": 44, "ah": 51}
UPPER_NEXT = {"tcp": 6, "udp": 17, "icmp": 58}


def extension(kind, next_header):
    if kind == "frag":
        offset = 0 if rng.random() < 0.7 else rng.randint(1, 8191)
        return IPv6ExtHdrFragment(nh=next_header, offset=offset, m=rng.randrange(2),
                                  id=rng.getrandbits(32))
    if kind == "routing":
        # Scapy reads the routing data as whole addresses, so the length is
        # even, and segment routing (type 4) has a layout of its own
        addresses = [rng.ip6() for _ in range(small_length(2, 20))]
        return IPv6ExtHdrRouting(nh=next_header, type=rng.choice([0, 2, 3]),
                                 segleft=rng.randrange(4), addresses=addresses)
    length = small_length(4, 40)
    room = 8 * (length + 1) - 2
    options = []
    while room > 0:
        part = min(room, 257)
        if room - part == 1:
            part -= 2
        options.append(PadN(optdata=b"\x00" * (part - 2)))
        room -= part
    cls = IPv6ExtHdrHopByHop if kind == "hop" else IPv6ExtHdrDestOpt
    return cls(nh=next_header, len=length, options=options)


def ipv6(depth):
    chain = [rng.choice(list(EXTENSIONS)) for _ in range(rng.choice([0, 0, 1, 1, 2, 3, 4, 6]))]
    kind = rng.choice(["tcp", "udp", "udp", "icmp", "other"])
    next_header = UPPER_NEXT.get(kind, rng.choice([59, 4, 50, 135]))
    payload = upper(kind, depth, 6)
    for name in reversed(chain):
        if name == "ah":
            payload = ah(next_header, payload)
        else:
            payload = extension(name, next_header) / payload
        next_header = EXTENSIONS[name]
    return IPv6(nh=next_header, hlim=rng.randrange(256), src=rng.ip6(), dst=rng.ip6(),
                fl=rng.randrange(1 << 20)) / payload


def arp():
    if rng.random() < 0.7:
        return ARP(op=rng.choice([1, 2]), hwsrc=rng.mac(), psrc=rng.ip4(), pdst=rng.ip4())
    hwlen = rng.randrange(256) if rng.random() < 0.2 else rng.randint(0, 10)
    plen = rng.randrange(256) if rng.random() < 0.2 else rng.randint(0, 18)
    body = bytes([0, 1, 0x08, 0, hwlen, plen, 0, rng.choice([1, 2])])
    return Raw(body + random_bytes(2 * hwlen + 2 * plen))


def mpls(depth):
    labels = rng.randint(1, 4) if rng.random() < 0.7 else rng.randint(5, 13)
    bottom = rng.random() < 0.9
    stack = None
    for number in range(labels):
        label = MPLS(label=rng.randrange(1 << 20), cos=rng.randrange(8),
                     s=int(bottom and number == labels - 1), ttl=rng.randrange(256))
        stack = label if stack is None else stack / label
    choice = rng.random()
    if choice < 0.4:
        return stack / ipv4(depth)
    if choice < 0.8:
        return stack / ipv6(depth)
    # Ethernet pseudowire control word, or any first nibble but 4 and 6
    first = rng.choice([0, 1, 2, 3, 5, 7, 8, 9, 10, 11, 12, 13, 14, 15])
    return stack / Raw(bytes([first << 4 | rng.randrange(16)]) + random_bytes(rng.randint(3, 40)))


def frame(depth=0):
    """A whole Ethernet frame, headers only."""
    choice = rng.random()
    if choice < 0.3:
        return link(0x0800) / ipv4(depth)
    if choice < 0.6:
        return link(0x86DD) / ipv6(depth)
    if choice < 0.8:
        return link(rng.choice([0x8847, 0x8848]), rng.choice([0, 0, 1, 2])) / mpls(depth)
    if choice < 0.9:
        return link(0x0806) / arp()
    return link(rng.choice([0x88CC, 0x9100, 0x8035, 0x0842, 0x22F0])) / Raw(random_bytes(46))


def tunnel(kind):
    """VXLAN frame whose inner frame is an MPLS stack or ARP, the only way
    these headers reach the window end within twelve steps."""
    ihl = rng.randint(5, 15)
    outer = link(0x0800, rng.randint(0, 3)) / IP(ihl=ihl, proto=17, src=rng.ip4(), dst=rng.ip4(),
                                                  options=ip_options(ihl))
    outer /= UDP(sport=rng.randrange(49152, 65536), dport=VXLAN_PORT)
    outer /= VXLAN(flags=0x08, vni=rng.randrange(1 << 24))
    if kind == "mpls":
        return outer / link(rng.choice([0x8847, 0x8848]), rng.randint(0, 2)) / mpls(1)
    return outer / link(0x0806, rng.randint(0, 3)) / arp()


def sized(packet):
    """Frame bytes: padded short, padded long, or cut inside the headers."""
    data = bytes(packet)
    mode = rng.random()
    if mode < 0.25 and len(data) > MIN_FRAME:
        return data[:rng.randint(MIN_FRAME, min(len(data), WINDOW))]
    if mode < 0.4:
        cuts = [cut for _, cut in edges(data) if MIN_FRAME <= cut <= min(len(data), WINDOW)]
        if cuts:
            return data[:rng.choice(cuts)]
    if mode < 0.7 and len(data) <= WINDOW:
        size = rng.randint(max(len(data), MIN_FRAME), WINDOW)
    else:
        size = rng.randint(max(len(data), WINDOW + 1), MAX_FRAME)
    return data + random_bytes(size - len(data))


READS = {cls: name for name, classes in SCAPY_CLASSES.items() for cls in classes}


def edges(data):
    """(header, byte count) around the start, the end of the bytes read and
    the end of each header, where a cut or the window end changes the
    outcome."""
    points = set()
    for layer, offset in scapy_layers(Ether(data)):
        if type(layer) in READS:
            name = READS[type(layer)]
            size = len(layer) - len(layer.payload)
            for end in (offset, offset + HEADERS[name][1], offset + size):
                points.update((name, end + shift) for shift in (-1, 0, 1))
    return sorted(points)


def straddling():
    """A long frame with a header read across the window end, or ending
    within a byte of it. Each header gets its turn, as the deep ones rarely
    reach the window end."""
    wanted = rng.choice(list(HEADERS))
    for attempt in range(40):
        data = bytes(tunnel(wanted) if wanted in ("mpls", "arp") else frame())
        ends = []
        for layer, offset in scapy_layers(Ether(data)):
            if type(layer) in READS:
                name = READS[type(layer)]
                if offset <= WINDOW and offset + HEADERS[name][1] >= WINDOW - 1:
                    ends.append(name)
        if wanted in ends or ends and attempt >= 30:
            size = rng.randint(max(len(data), WINDOW + 1), MAX_FRAME)
            return data + random_bytes(size - len(data))
    return sized(frame())


# =============================================================================
# Output
# =============================================================================
# =============================================================================
# Checksum set
# =============================================================================
# Header bytes that a wrong checksum may be planted in. Version and IHL, the
# total length, the fragment field and the protocol stay, so that Scapy's
# dissection and the program's path are those of the valid header.
SPOILABLE = [1, 4, 5, 8, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19]


def csum_ipv4(upper_layer):
    ihl = rng.randint(5, 15) if rng.random() < 0.6 else 5
    return IP(ihl=ihl, ttl=rng.randrange(1, 256), id=rng.randrange(65536), src=rng.ip4(), dst=rng.ip4(),
              tos=rng.randrange(256), options=ip_options(ihl)) / upper_layer


def csum_upper():
    kind = rng.choice(["tcp", "udp", "icmp"])
    if kind == "tcp":
        return tcp()
    if kind == "udp":
        sport = rng.randrange(49152, 65536)
        return UDP(sport=sport, dport=rng.choice([53, 123, 2000, 40000])) / \
            Raw(random_bytes(rng.randint(0, 16)))
    return icmp4()


def csum_frame():
    """Ethernet and IPv4, plain or as the outer and inner headers of VXLAN."""
    if rng.random() < 0.5:
        return link(0x0800, rng.choice([0, 0, 1, 2])) / csum_ipv4(csum_upper())
    inner = link(0x0800, rng.choice([0, 1])) / csum_ipv4(csum_upper())
    vxlan = VXLAN(flags=0x08, vni=rng.randrange(1 << 24)) / inner
    outer_udp = UDP(sport=rng.randrange(49152, 65536), dport=VXLAN_PORT) / vxlan
    return link(0x0800, rng.choice([0, 0, 1])) / csum_ipv4(outer_udp)


def spoil(data):
    """Leaves every IPv4 header valid, or spoils some: a flipped bit, a zero
    or a random checksum field."""
    data = bytearray(data)
    for layer, offset in scapy_layers(Ether(bytes(data))):
        if type(layer) is not IP or rng.random() < 0.6:
            continue
        mode = rng.random()
        if mode < 0.5:
            ihl = 4 * layer.ihl
            at = offset + rng.choice(SPOILABLE + list(range(20, max(ihl, 20))))
            data[at] ^= 1 << rng.randrange(8)
        elif mode < 0.7:
            data[offset + 10:offset + 12] = b"\0\0"
        else:
            data[offset + 10:offset + 12] = random_bytes(2)
    return bytes(data)


def csum_frames():
    frames = []
    for _ in range(CSUM_PACKETS):
        data = spoil(bytes(csum_frame()))
        mode = rng.random()
        if mode < 0.55:
            size = rng.randint(max(len(data), MIN_FRAME), max(len(data), WINDOW))
        elif mode < 0.65 and len(data) > MIN_FRAME:
            size = rng.randint(MIN_FRAME, len(data))
        else:
            size = rng.randint(max(len(data), WINDOW + 1), 600)
        frames.append((data + random_bytes(size))[:size])
    return frames


# =============================================================================
# Label stack sets
# =============================================================================
def label_stack(depth):
    stack = None
    for number in range(depth):
        label = MPLS(label=rng.randrange(1 << 20), cos=rng.randrange(8),
                     s=int(number == depth - 1), ttl=rng.randrange(256))
        stack = label if stack is None else stack / label
    return stack


def stack_payload(version):
    sport = rng.randrange(49152, 65536)
    if version == 4:
        layer = IP(ttl=rng.randrange(1, 256), id=rng.randrange(65536), src=rng.ip4(),
                   dst=rng.ip4())
    else:
        layer = IPv6(hlim=rng.randrange(256), fl=rng.randrange(1 << 20), src=rng.ip6(),
                     dst=rng.ip6())
    if rng.random() < 0.5:
        return layer / TCP(sport=sport, dport=rng.randrange(1024), flags="S")
    return layer / UDP(sport=sport, dport=rng.randrange(1024, VXLAN_PORT))


def stack_frames():
    """Every depth from 1 to STACK_DEPTH_MAX with IPv4 and with IPv6, in
    short and long frames, and a frame cut inside each stack that runs past
    the least frame size."""
    frames = []
    for depth in range(1, STACK_DEPTH_MAX + 1):
        for _ in range(STACK_ROUNDS):
            for version in (4, 6):
                tags = rng.choice([0, 0, 0, 1, 2])
                data = bytes(link(rng.choice([0x8847, 0x8848]), tags) / label_stack(depth) /
                             stack_payload(version))
                if len(data) <= WINDOW and rng.random() < 0.6:
                    size = rng.randint(max(len(data), MIN_FRAME), WINDOW)
                else:
                    size = rng.randint(max(len(data), WINDOW + 1), 600)
                frames.append(data + random_bytes(size - len(data)))
        head = bytes(link(0x8847, 0))
        end = len(head) + LABEL_BYTES * depth
        if end > MIN_FRAME:
            data = head + bytes(label_stack(depth) / stack_payload(4))
            frames.append(data[:rng.randint(MIN_FRAME, min(end, WINDOW))])
    return frames


def line_frames(size):
    """Frames of exactly size bytes: Ethernet, a stack and an IPv4 or IPv6
    header where they fit, or a deeper stack that the frame end cuts."""
    frames = []
    ipv4_most = (size - 14 - 20) // LABEL_BYTES
    ipv6_most = (size - 14 - 40) // LABEL_BYTES
    for _ in range(LINE_PACKETS):
        choice = rng.random()
        head = Ether(src=rng.mac(), dst=rng.mac(), type=rng.choice([0x8847, 0x8848]))
        if choice < 0.6:
            depth = rng.randint(1, ipv4_most)
            layer = IP(ttl=rng.randrange(1, 256), id=rng.randrange(65536), src=rng.ip4(),
                       dst=rng.ip4(), proto=47)
            if 14 + LABEL_BYTES * depth + 28 <= size:
                layer = IP(ttl=rng.randrange(1, 256), id=rng.randrange(65536), src=rng.ip4(),
                           dst=rng.ip4()) / \
                    UDP(sport=rng.randrange(49152, 65536), dport=rng.randrange(1024, VXLAN_PORT))
            packet = head / label_stack(depth) / layer
        elif choice < 0.85:
            depth = rng.randint(1, ipv6_most)
            packet = head / label_stack(depth) / IPv6(nh=59, hlim=rng.randrange(256),
                                                      src=rng.ip6(), dst=rng.ip6())
        else:
            depth = rng.randint(ipv4_most + 1, STACK_DEPTH_MAX)
            packet = head / label_stack(depth) / stack_payload(4)
        data = bytes(packet)[:size]
        frames.append(data + random_bytes(size - len(data)))
    return frames


# =============================================================================
# Output
# =============================================================================
def write_set(outdir, name, frames):
    pcap = os.path.join(outdir, name + ".pcap")
    packets = [Ether(data) for data in frames]
    for number, packet in enumerate(packets):
        packet.time = number
    wrpcap(pcap, packets)
    ports = [rng.randrange(PORTS) for _ in frames]

    dissected = rdpcap(pcap)
    if [bytes(packet) for packet in dissected] != frames:
        sys.exit("%s: packets read back differ from those written" % pcap)
    endings = {}
    where = {}
    types = {}
    checked = {True: 0, False: 0}
    with open(os.path.join(outdir, name + ".offsets"), "w") as offsets, \
            open(os.path.join(outdir, name + ".endings"), "w") as ending_lines:
        for number, (port, packet, data) in enumerate(zip(ports, dissected, frames)):
            try:
                entries, ending, last, verdicts = expected_map(packet, data)
            except Disagreement as error:
                sys.exit("%s packet %d: %s\n%s" % (name, number, error, packet.summary()))
            endings[ending] = endings.get(ending, 0) + 1
            if ending != "NONE":
                where[ending, last] = where.get((ending, last), 0) + 1
            for code, _ in entries:
                types[code] = types.get(code, 0) + 1
            for _, passed in verdicts:
                checked[passed] += 1
            items = ["%d:%d" % entry for entry in entries]
            items += ["csum:%d:%s" % (at, "ok" if passed else "bad") for at, passed in verdicts]
            offsets.write(" ".join(["%d %d" % (port, len(entries))] + items) + "\n")
            ending_lines.write(ending + "\n")
    print("%s: %d packets, %d long" % (name, len(frames),
                                       sum(len(data) > WINDOW for data in frames)))
    print("%s endings: %s" % (name, " ".join("%s %d" % item for item in sorted(endings.items()))))
    for kind in sorted({kind for kind, _ in where}):
        print("%s %s at: %s" % (name, kind, " ".join("%s %d" % (header, count)
                                                     for (other, header), count
                                                     in sorted(where.items()) if other == kind)))
    print("%s headers: %s" % (name, " ".join("0x%02X %d" % item for item in sorted(types.items()))))
    print("%s checksums: %d valid, %d wrong" % (name, checked[True], checked[False]))


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)

    frames = []
    for _ in range(PACKETS):
        choice = rng.random()
        if choice < 0.15:
            frames.append(straddling())
        elif choice < 0.2:
            frames.append(sized(tunnel(rng.choice(["mpls", "arp"]))))
        else:
            frames.append(sized(frame()))
    write_set(outdir, "std", frames)

    rng.seed(CSUM_SEED)
    write_set(outdir, "csum", csum_frames())

    rng.seed(STACK_SEED)
    write_set(outdir, "mpls", stack_frames())
    rng.seed(LINE_SEED)
    write_set(outdir, "mpls64", line_frames(64))
    write_set(outdir, "mpls65", line_frames(65))


if __name__ == "__main__":
    main()
