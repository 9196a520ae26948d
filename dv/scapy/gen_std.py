#!/usr/bin/env python3
# =============================================================================
# gen_std.py : Scapy packets and header offsets for standard programs
# =============================================================================
"""Usage: gen_std.py OUTDIR

Writes simple.pcap, simple.offsets, tunnel12.pcap and tunnel12.offsets. Each
offsets line is '<port> <count> <type>:<offset> ...' for one packet of the
pcap, in order, taken from Scapy's dissection of the pcap as read back.
"""

import os
import sys

from scapy.all import (ARP, GRE, ICMP, IP, UDP, TCP, Dot1AD, Dot1Q, Ether, ICMPv6EchoReply,
                       ICMPv6EchoRequest, IPOption_NOP, IPv6, IPv6ExtHdrHopByHop, Raw,
                       bind_layers, rdpcap, wrpcap)
from scapy.contrib.mpls import MPLS
from scapy.layers.vxlan import VXLAN

from nwl_fields import FieldRandom

SEED = 20260101
WINDOW = 128
MAP_ENTRIES = 12
ROUNDS = 15
TUNNELS = 200

# Scapy binds MPLS after Ethernet only, and tunnel12 carries it after a VLAN tag
bind_layers(Dot1Q, MPLS, type=0x8847)

# =============================================================================
# Header maps of the programs
# =============================================================================
# State: {Scapy layer: (header type, next state)}. A layer not listed in the
# current state ends the map, as the program stops there.
L3 = {"IP": (0x03, "ip4"), "IPv6": (0x04, "ip6"), "ARP": (0x07, "end")}
SIMPLE_MAP = {
    "start": {"Ether": (0x01, "ether")},
    "ether": dict(L3, Dot1Q=(0x02, "vlan")),
    "vlan": L3,
    "ip4": {"TCP": (0x05, "end"), "UDP": (0x06, "end"), "ICMP": (0x08, "end")},
    "ip6": {"TCP": (0x05, "end"), "UDP": (0x06, "end"),
            "ICMPv6EchoRequest": (0x08, "end"), "ICMPv6EchoReply": (0x08, "end")},
}

TUNNEL_STACK = [
    {"Ether": 0x01}, {"Dot1Q": 0x02, "Dot1AD": 0x02}, {"Dot1Q": 0x02},
    {"MPLS": 0x09}, {"MPLS": 0x09}, {"MPLS": 0x09},
    {"IP": 0x03}, {"UDP": 0x06}, {"VXLAN": 0x0A},
    {"Ether": 0x01}, {"IP": 0x03}, {"TCP": 0x05, "UDP": 0x06},
]
TUNNEL_MAP = {step: {name: (code, step + 1) for name, code in names.items()}
              for step, names in enumerate(TUNNEL_STACK)}


def header_map(packet, states, state):
    """(type, offset) of the mapped headers, from Scapy's layers."""
    entries = []
    offset = 0
    length = len(packet)
    layer = packet
    while layer and len(entries) < MAP_ENTRIES:
        name = type(layer).__name__
        header = len(layer) - len(layer.payload)
        if name not in states.get(state, {}) or offset >= WINDOW:
            break
        # A short packet must hold the whole header, else it is truncated
        if length <= WINDOW and offset + header > length:
            break
        code, state = states[state][name]
        entries.append((code, offset))
        offset += header
        layer = layer.payload
    return entries


# =============================================================================
# Random fields
# =============================================================================
rng = FieldRandom(SEED)


def frame_size():
    if rng.random() < 0.5:
        return rng.randint(64, WINDOW)
    return rng.randint(WINDOW + 1, 1518)


def pad(packet, size):
    """Random payload up to size bytes, never cutting the headers."""
    extra = max(size - len(packet), 0)
    return packet / Raw(bytes(rng.randrange(256) for _ in range(extra)))


def tcp():
    options = [("NOP", None)] * rng.randint(0, 40)
    return TCP(sport=rng.randrange(65536), dport=rng.randrange(65536),
               seq=rng.getrandbits(32), flags="A", options=options)


def udp():
    return UDP(sport=rng.randrange(1024, 65536), dport=rng.randrange(1024, 65536))


# =============================================================================
# simple.nwl
# =============================================================================
def simple_l3(path, options):
    if path == "arp":
        return ARP(op=rng.choice([1, 2]), hwsrc=rng.mac(), psrc=rng.ip4(), pdst=rng.ip4())
    if path.startswith("ip6"):
        l3 = IPv6(src=rng.ip6(), dst=rng.ip6(), hlim=64)
    else:
        nops = [IPOption_NOP()] * rng.randint(1, 40) if options else []
        l3 = IP(src=rng.ip4(), dst=rng.ip4(), ttl=64, options=nops)

    if path.endswith("tcp"):
        return l3 / tcp()
    if path.endswith("udp"):
        return l3 / udp()
    if path == "ip4_icmp":
        return l3 / ICMP(type=8, id=rng.randrange(65536))
    if path == "ip6_icmp":
        echo = rng.choice([ICMPv6EchoRequest, ICMPv6EchoReply])
        return l3 / echo(id=rng.randrange(65536))
    # Protocols the program does not follow: GRE and a hop-by-hop header
    if path == "ip4_other":
        return l3 / GRE() / IP(src=rng.ip4(), dst=rng.ip4()) / udp()
    return l3 / IPv6ExtHdrHopByHop() / udp()


def simple_packets():
    paths = ["ip4_tcp", "ip4_udp", "ip4_icmp", "ip4_other"]
    cases = [(path, options) for path in paths for options in (False, True)]
    cases += [(path, False) for path in ("ip6_tcp", "ip6_udp", "ip6_icmp", "ip6_other", "arp")]
    packets = []
    for _ in range(ROUNDS):
        for path, options in cases:
            for vlan in (False, True):
                packet = Ether(src=rng.mac(), dst=rng.mac())
                if vlan:
                    packet /= Dot1Q(vlan=rng.randrange(4096), prio=rng.randrange(8))
                packets.append(pad(packet / simple_l3(path, options), frame_size()))
    return packets


# =============================================================================
# tunnel12.nwl
# =============================================================================
def tunnel_packet():
    outer = Ether(src=rng.mac(), dst=rng.mac())
    if rng.random() < 0.5:
        outer /= Dot1AD(vlan=rng.randrange(4096))
    else:
        outer /= Dot1Q(vlan=rng.randrange(4096))
    outer /= Dot1Q(vlan=rng.randrange(4096))
    for bottom in (0, 0, 1):
        outer /= MPLS(label=rng.randrange(1 << 20), cos=rng.randrange(8), s=bottom,
                      ttl=rng.randrange(256))
    outer /= IP(src=rng.ip4(), dst=rng.ip4())
    # Scapy dissects UDP by the first binding that matches, and source ports
    # such as 9996 (NetFlow) win over destination port 4789. The source port
    # is drawn from the dynamic range, as VXLAN endpoints do, where Scapy
    # binds nothing.
    outer /= UDP(sport=rng.randrange(49152, 65536), dport=4789)
    # Flag bits 2 and 7 would change the VXLAN layout, so they stay clear
    outer /= VXLAN(flags=0x08 | (rng.randrange(256) & 0x73), vni=rng.randrange(1 << 24))
    inner = Ether(src=rng.mac(), dst=rng.mac()) / IP(src=rng.ip4(), dst=rng.ip4())
    inner /= tcp() if rng.random() < 0.5 else udp()
    packet = outer / inner
    size = rng.randint(len(packet), 1518) if rng.random() < 0.5 else len(packet)
    return pad(packet, max(size, 64))


# =============================================================================
# Output
# =============================================================================
def write_set(outdir, name, packets, states, start):
    pcap = os.path.join(outdir, name + ".pcap")
    for number, packet in enumerate(packets):
        packet.time = number
    wrpcap(pcap, packets)
    ports = [rng.randrange(8) for _ in packets]
    dissected = rdpcap(pcap)
    if len(dissected) != len(packets):
        sys.exit("%s: %d packets written, %d read back" % (pcap, len(packets), len(dissected)))
    with open(os.path.join(outdir, name + ".offsets"), "w") as offsets:
        for port, packet in zip(ports, dissected):
            entries = header_map(packet, states, start)
            pairs = " ".join("%d:%d" % entry for entry in entries)
            offsets.write(("%d %d %s" % (port, len(entries), pairs)).rstrip() + "\n")
    print("%s: %d packets" % (name, len(packets)))


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    os.makedirs(sys.argv[1], exist_ok=True)
    write_set(sys.argv[1], "simple", simple_packets(), SIMPLE_MAP, "start")
    write_set(sys.argv[1], "tunnel12", [tunnel_packet() for _ in range(TUNNELS)],
              TUNNEL_MAP, 0)


if __name__ == "__main__":
    main()
