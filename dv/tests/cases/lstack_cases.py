#!/usr/bin/env python3
# =============================================================================
# lstack_cases.py : Writes the label stack and strided field case files
# =============================================================================
# Usage: dv/tests/cases/lstack_cases.py
# Writes lstack.pkts, label stacks for std.nwl, and lstride.pkts, packets for
# lstride.nwl, next to this script. The expected outcome of each packet
# follows from the Programming Reference, sections 2.2, 2.3 and 7.5, without
# the C model, and is written as a comment above it.

import os
import random

from std_cases import build, eth, ipv4, ipv6, mpls, raw, tcp, udp, vlan

HERE = os.path.dirname(os.path.abspath(__file__))
SEED = 20261223
UDP_PLAIN = 53
LABEL_RUN = 15
LABEL_BYTES = 4
WINDOW = 128

rng = random.Random(SEED)


# =============================================================================
# Label stacks
# =============================================================================
def stack(depth, bottom=True):
    """depth labels with random TC and TTL, the last one the bottom label."""
    return [mpls(rng.randrange(1 << 20), int(bottom and i == depth - 1), rng.randrange(8),
                 rng.randrange(256)) for i in range(depth)]


def payload(version, proto=17):
    if proto == 59:
        return [ipv4(59)] if version == 4 else [ipv6(59)]
    if version == 4:
        return [ipv4(proto), udp(UDP_PLAIN) if proto == 17 else tcp()]
    return [ipv6(proto), udp(UDP_PLAIN) if proto == 17 else tcp()]


def stack_steps(data, visited):
    """Steps of std.nwl over a packet, as (type, offset, size), and its
    outcome as (kind, step). An MPLS step follows section 7.5 on the
    received bytes, and the other headers are taken whole, as in std.nwl,
    where each of them reads up to its end."""
    length = len(data)
    long_packet = length > WINDOW
    winlen = min(length, WINDOW)
    headers = {offset: (kind, size) for kind, offset, size in visited}
    steps = []
    offset = 0
    label_next = False
    for step in range(12):
        if label_next:
            kind, size = 0x12, LABEL_BYTES
        elif offset in headers:
            kind, size = headers[offset]
        else:
            return steps, ("UNPARSED", step)
        touch = 5 if kind == 0x12 else size
        if long_packet and (offset > WINDOW - 1 or offset + touch > WINDOW):
            return steps, ("WINDOW", step)
        if not long_packet and offset + touch > winlen:
            return steps, ("TRUNCATED", step)
        if kind == 0x12 and not data[offset + 2] & 1:
            run = LABEL_RUN
            for element in range(1, LABEL_RUN):
                at = offset + LABEL_BYTES * element + 2
                if at < winlen and data[at] & 1:
                    run = element
                    break
            size = LABEL_BYTES * run
            if not long_packet and offset + size > winlen:
                return steps, ("TRUNCATED", step)
            follows = label_next = True
        else:
            follows = offset + size in headers
            label_next = False
            if kind == 0x12:
                follows = follows and data[offset + 4] >> 4 in (4, 6)
        if follows and step == 11:
            return steps, ("DEPTH", step)
        steps.append((kind, offset, size))
        if not follows:
            return steps, "DONE"
        offset += size
    return steps, ("UNPARSED", 12)


def stack_cases():
    cases = []
    # First bottom label at each element of the first step
    for element in range(1, LABEL_RUN + 1):
        version = 4 if element % 2 else 6
        cases.append((f"B{element}", f"first bottom label at element {element}, IPv{version}",
                      [eth(0x8847)] + stack(element + 1) + payload(version), "DONE", 128))
    # Depths whose step count the test checks
    for depth in (1, 2, 15, 16, 17):
        for version in (4, 6):
            cases.append((f"S{depth}v{version}", f"{depth} labels, IPv{version}",
                          [eth(0x8848 if version == 6 else 0x8847)] + stack(depth) +
                          payload(version, 59 if depth > 15 else 17), "DONE", 128))
    cases.append(("S40v4", "40 labels, IPv4, past the window",
                  [eth(0x8847)] + stack(40) + payload(4), ("WINDOW", 3), 240))
    cases.append(("S40v6", "40 labels after a tag, IPv6, past the window",
                  [eth(0x8100), vlan(12, 0x8847)] + stack(40) + payload(6), ("WINDOW", 4), 260))
    # No bottom label among the first 16
    cases.append(("N1", "20 labels, the word runs again", [eth(0x8847)] + stack(20) + payload(4),
                  "DONE", 128))
    cases.append(("N2", "16 labels without a bottom label, then one",
                  [eth(0x8847)] + stack(16, bottom=False) + stack(1) + payload(4), "DONE", 128))
    cases.append(("N3", "two tags and 19 labels, UDP",
                  [eth(0x88A8), vlan(1, 0x8100), vlan(2, 0x8847)] + stack(19) +
                  payload(4), "DONE", 128))
    # Packet end inside and right after the stack
    cases.append(("C1", "20 labels cut at 64 bytes, inside the first run",
                  [eth(0x8847)] + stack(20) + payload(4), ("TRUNCATED", 1), 64))
    cases.append(("C2", "20 labels cut at 80 bytes, bottom label not received",
                  [eth(0x8847)] + stack(20) + payload(4), ("TRUNCATED", 2), 80))
    cases.append(("C3", "five labels ending the packet",
                  [eth(0x8847)] + stack(5), ("TRUNCATED", 2), 34))
    cases.append(("C4", "17 labels ending the packet",
                  [eth(0x8847)] + stack(17), ("TRUNCATED", 3), 82))
    cases.append(("C5", "six labels, packet ends before the S bit of the bottom label",
                  [eth(0x8847)] + stack(6), ("TRUNCATED", 1), 36))
    cases.append(("C6", "six labels, packet ends after the S bit of the bottom label",
                  [eth(0x8847)] + stack(6), ("TRUNCATED", 2), 37))
    cases.append(("C7", "three labels and the payload nibble, IPv4 cut",
                  [eth(0x8847)] + stack(3) + [ipv4(17)], ("TRUNCATED", 3), 27))
    cases.append(("C8", "30 labels without a bottom label in 128 bytes",
                  [eth(0x8847)] + stack(30, bottom=False), ("TRUNCATED", 2), 128))
    # Window end of a longer packet
    cases.append(("W1", "30 labels across byte 127",
                  [eth(0x8847)] + stack(30) + payload(4), ("WINDOW", 3), 200))
    cases.append(("W2", "bottom label at 126, its S bit in byte 128",
                  [eth(0x8847)] + stack(29) + payload(4), ("WINDOW", 3), 200))
    cases.append(("W3", "bottom label at 122, nibble at 126, IPv4 past the window",
                  [eth(0x8847)] + stack(28) + payload(4), ("WINDOW", 4), 200))
    cases.append(("W4", "bottom label at 122 of a 129-byte packet",
                  [eth(0x8847)] + stack(28) + payload(4, 59), ("WINDOW", 4), 129))
    cases.append(("W5", "tag and 28 labels, bottom label at 126 after a run of 12",
                  [eth(0x8100), vlan(3, 0x8847)] + stack(28) + payload(6), ("WINDOW", 4), 200))
    # Step 11
    cases.append(("D1", "nine tags and 16 labels, bottom label at step 11",
                  [eth(0x88A8)] + [vlan(20 + i, 0x8100 if i < 8 else 0x8847) for i in range(9)] +
                  stack(16) + payload(4), ("DEPTH", 11), 160))
    cases.append(("D2", "eight tags and two labels, IPv4 at step 11",
                  [eth(0x88A8)] + [vlan(20 + i, 0x8100 if i < 7 else 0x8847) for i in range(8)] +
                  stack(2) + [ipv4(59)], "DONE", 160))
    return cases


# =============================================================================
# Strided fields and CTZ, lstride.nwl
# =============================================================================
def gather(data, region, bit, width, stride):
    """Strided field value: bit i is region bit bit + 8 x stride x i, zero
    when its byte is not received (Programming Reference, section 2.2)."""
    value = 0
    for i in range(width):
        position = bit + 8 * stride * i
        byte = region + position // 8
        if byte < min(len(data), WINDOW) and data[byte] & (0x80 >> (position % 8)):
            value |= 1 << i
    return value


def ctz(value):
    return 32 if value == 0 else (value & -value).bit_length() - 1


def set_gathered(data, region, bit, stride, bits):
    for i in bits:
        position = bit + 8 * stride * i
        data[region + position // 8] |= 0x80 >> (position % 8)


def clear_gathered(data, region, bit, width, stride):
    for i in range(width):
        position = bit + 8 * stride * i
        data[region + position // 8] &= ~(0x80 >> (position % 8)) & 0xFF


# Word layout of lstride.nwl: (region byte of the word, bit, width, stride)
STRIDE2 = (0, 15, 32, 2)
STRIDE8 = (9, 63, 8, 8)
STRIDE4 = (76, 7, 16, 4)


def stride_case(length, first, two, eight, four):
    """Packet of length bytes with the first 32-bit word first and the
    gathered bits of the three words given as lists of element numbers. The
    gathered bits of stride 2 are the last bits of bytes 1 and 3, so they
    override the first word there."""
    data = bytearray(rng.randrange(256) for _ in range(max(length, 160)))
    data[0:4] = first.to_bytes(4, "big")
    for (region, bit, width, stride), bits in ((STRIDE2, two), (STRIDE8, eight),
                                               (STRIDE4, four)):
        clear_gathered(data, region, bit, width, stride)
        set_gathered(data, region, bit, stride, bits)
    return bytes(data[:length])


def stride_note(data):
    two = gather(data, *STRIDE2)
    first = int.from_bytes(data[0:4], "big")
    eight = gather(data, *STRIDE8)
    plain = int.from_bytes(data[9:11], "big")
    four = gather(data, *STRIDE4)
    return (f"stride 2 0x{two:08x} CTZ {ctz(two)}, word 0x{first:08x} CTZ {ctz(first)}, "
            f"stride 8 0x{eight:02x} CTZ with 0x{plain:04x} {ctz(eight | plain)}, shifted "
            f"{ctz(eight << 24 & 0xFFFFFFFF)}, stride 4 0x{four:04x} CTZ {ctz(four)}")


def stride_cases():
    cases = []
    cases.append(("T1", "nothing gathered", stride_case(160, 0, [], [], [])))
    cases.append(("T2", "last bits at region bit 511",
                  stride_case(160, 0x80000000, [31], [7], [15])))
    cases.append(("T3", "first bits", stride_case(160, 0x00010000, [0], [0], [0])))
    cases.append(("T4", "every bit", stride_case(200, 0xFFFFFFFF, range(32), range(8),
                                                 range(16))))
    cases.append(("T5", "bit 31 alone in the plain word, middle bits gathered",
                  stride_case(140, 0x80000000, [14, 30], [3, 6], [9])))
    cases.append(("T20", "bit 31 alone in every gathered value",
                  stride_case(160, 0x80000000, [31], [7], [])))
    cases.append(("T6", "short packet, gathered bytes past the end read as zero",
                  stride_case(24, 0x40000000, [0, 4, 8, 12, 31], [0, 1, 7], [0, 15])))
    cases.append(("T7", "long packet, stride 4 bits past byte 127 read as zero",
                  stride_case(300, 0x00010000, [5], [2], [13, 14, 15])))
    for number in range(8, 20):
        length = rng.choice([16, 40, 64, 100, 128, 129, 256])
        pick = lambda width: [i for i in range(width) if rng.random() < 0.3]
        cases.append((f"T{number}", "random bits",
                      stride_case(length, rng.getrandbits(32) & rng.getrandbits(32), pick(32),
                                  pick(8), pick(16))))
    return cases


# =============================================================================
# Output
# =============================================================================
def header(name, title):
    return ["# " + "=" * 77,
            f"# {name} : {title}",
            "# " + "=" * 77,
            "# Written by lstack_cases.py, which also gives the expected outcomes.",
            ""]


def main():
    lines = header("lstack.pkts", "Label stacks for std.nwl")
    lines.insert(4, "# Bytes after the headers count up from 0x30.")
    for index, (label, note, headers, expect, length) in enumerate(stack_cases()):
        data, visited = build(headers, length)
        steps, seen = stack_steps(data, visited)
        if seen != expect:
            raise SystemExit(f"{label}: the steps end in {seen}, the case expects {expect}")
        mpls_at = " ".join(str(offset) for kind, offset, _ in steps if kind == 0x12)
        if expect == "DONE":
            text = f"DONE, end {steps[-1][1] + steps[-1][2]}"
        else:
            text = f"{expect[0]} at step {expect[1]}"
        lines.append(f"# {label} {note}, {length} bytes, MPLS steps at {mpls_at or 'none'}, "
                     f"{text}")
        lines.append(f"{index % 8} {data.hex()}")
        lines.append("")
    with open(os.path.join(HERE, "lstack.pkts"), "w") as handle:
        handle.write("\n".join(lines))

    lines = header("lstride.pkts", "Strided fields and CTZ for lstride.nwl")
    for index, (label, note, data) in enumerate(stride_cases()):
        lines.append(f"# {label} {note}, {len(data)} bytes: {stride_note(data)}")
        lines.append(f"{index % 8} {data.hex()}")
        lines.append("")
    with open(os.path.join(HERE, "lstride.pkts"), "w") as handle:
        handle.write("\n".join(lines))


if __name__ == "__main__":
    main()
