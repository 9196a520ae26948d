#!/usr/bin/env python3
# =============================================================================
# csum_cases.py : Writes the directed case file of csum.nwl
# =============================================================================
# Usage: dv/tests/cases/csum_cases.py [--table]
# Writes csum.pkts next to this script. The expected outcome of each packet is
# stated with it from the checksum rules of the Programming Reference, and the
# sums that a case relies on are asserted here, without the C model. --table
# prints the expectations as C rows for the model self-test.

import os
import sys

from nwl_csum import ones_sum

HERE = os.path.dirname(os.path.abspath(__file__))
WINDOW = 128

# =============================================================================
# Checksum
# =============================================================================


def seal(data, size, at):
    """Sets the word at byte at so that bytes 0 to size - 1 sum to 0xFFFF."""
    data = bytearray(data)
    data[at:at + 2] = b"\0\0"
    word = 0xFFFF ^ ones_sum(bytes(data[:size]))
    data[at:at + 2] = bytes([word >> 8, word & 0xFF])
    assert ones_sum(bytes(data[:size])) == 0xFFFF
    return bytes(data)


def flip(data, bit):
    data = bytearray(data)
    data[bit // 8] ^= 0x80 >> (bit % 8)
    return bytes(data)


def filler(count, first=0x30):
    return bytes((first + i) & 0xFF for i in range(count))


def pad(data, length):
    return (data + filler(max(0, length - len(data)), 0xA0))[:length]


# =============================================================================
# Headers
# =============================================================================
def sized(size, length, select=None, sealed=True, at=None):
    """Header of a size-from-byte-0 word: byte 0 the size, byte 1 the select
    when given, the rest counting up. Sealed over its size, at word at."""
    body = bytearray(filler(max(size, 2) + 2, 0x11))
    body[0] = size
    if select is not None:
        body[1] = select
    data = bytes(body)
    if sealed:
        data = seal(data, size, 2 if at is None else at)
    return data[:max(size, 2)]


def chain(selects, bad=None):
    """Four-byte headers of word 2, sealed, with the header numbered bad
    spoilt in its last byte."""
    data = b""
    for number, select in enumerate(selects):
        head = seal(bytes([4, select, 0, 0]), 4, 2)
        if number == bad:
            head = flip(head, 31)
        data += head
    return data


# IPv4 header with a valid checksum (RFC 1071 style example)
IPV4 = bytes.fromhex("450000730000400040110000c0a80001c0a800c7")
IPV4 = seal(IPV4, 20, 10)
assert IPV4[10:12] == bytes.fromhex("b861")

# Header whose words other than the checksum sum to 0xFFFF
NEG_ZERO = seal(bytes.fromhex("45000054") + bytes(16), 20, 4)
assert NEG_ZERO[10:12] == b"\0\0"
NEG_ZERO_LOW = NEG_ZERO[:4] + (int.from_bytes(NEG_ZERO[4:6], "big") - 1).to_bytes(2, "big") + \
    NEG_ZERO[6:]

# =============================================================================
# Cases
# =============================================================================
# A case is (label, note, port, bytes, outcome). The outcome is ("DONE", end,
# headers) or (KIND, step, type, offset, headers), headers being the number of
# map entries.
T_SIZE = 0x40
T_REGION = 0x41
T_CHAIN = 0x42
T_REACH = 0x43
T_FIXED = 0x44

CASES = [
    # Size from byte 0, word 0 at offset 0
    ("O1", "size 20, valid", 0, pad(sized(20, 64), 64), ("DONE", 20, 1)),
    ("O2", "size 20, one bit wrong", 0, pad(flip(sized(20, 64), 77), 64),
     ("CHECKSUM", 0, T_SIZE, 0, 0)),
    ("O3", "size 3, odd, valid with the zero pad byte", 0,
     pad(bytes.fromhex("03fffc55"), 64), ("DONE", 3, 1)),
    ("O4", "size 3, valid only if byte 3 were summed", 0,
     pad(bytes.fromhex("03fefc01"), 64), ("CHECKSUM", 0, T_SIZE, 0, 0)),
    ("O5", "size 1", 0, pad(bytes.fromhex("01ff"), 64), ("CHECKSUM", 0, T_SIZE, 0, 0)),
    ("O6", "size 0, empty range", 0, pad(bytes.fromhex("00ff"), 64),
     ("CHECKSUM", 0, T_SIZE, 0, 0)),
    ("O7", "size 63, odd, valid, byte 63 not summed", 0,
     pad(sized(63, 64, at=60) + b"\x77", 64), ("DONE", 63, 1)),
    ("O8", "size 64, valid", 0, pad(sized(64, 64, at=62), 80), ("DONE", 64, 1)),
    ("O9", "size 65, bytes 0 to 63 sum to 0xFFFF", 0,
     pad(seal(bytes([65]) + filler(70, 0x11)[1:], 64, 62)[:64] + b"\0", 100),
     ("CHECKSUM", 0, T_SIZE, 0, 0)),
    ("O10", "size 65 in a long packet", 0,
     pad(seal(bytes([65]) + filler(70, 0x11)[1:], 64, 62)[:64] + b"\0", 200),
     ("CHECKSUM", 0, T_SIZE, 0, 0)),
    ("O11", "size 255 in a long packet", 0, pad(sized(255, 300)[:64], 300),
     ("CHECKSUM", 0, T_SIZE, 0, 0)),
    ("O12", "size 40 cut by the packet end", 0, sized(40, 40)[:30],
     ("TRUNCATED", 0, T_SIZE, 0, 0)),

    # Word 0 at offset 70
    ("P1", "size 58 ends at window byte 127, long packet", 6,
     pad(bytes(70) + sized(58, 64), 200), ("DONE", 128, 1)),
    ("P2", "size 59 crosses the window end", 6, pad(bytes(70) + sized(59, 64), 200),
     ("WINDOW", 0, T_SIZE, 70, 0)),
    ("P3", "size 65, range cut at window byte 127, ahead of CHECKSUM", 6,
     pad(bytes(70) + sized(65, 70), 200), ("WINDOW", 0, T_SIZE, 70, 0)),
    ("P4", "size 58 in a 128-byte packet", 6, pad(bytes(70) + sized(58, 64), 128),
     ("DONE", 128, 1)),
    ("P5", "size 58, one bit wrong, long packet", 6,
     pad(bytes(70) + flip(sized(58, 64), 400), 200), ("CHECKSUM", 0, T_SIZE, 70, 0)),

    # Region offset 8, size 20
    ("R1", "range at bytes 8 to 27, valid", 1, pad(bytes(8) + seal(filler(20), 20, 6), 64),
     ("DONE", 20, 1)),
    ("R2", "bytes 0 to 7 changed, outside the range", 1,
     pad(bytes.fromhex("ffffffffffffffff") + seal(filler(20), 20, 6), 64), ("DONE", 20, 1)),
    ("R3", "packet ends at byte 24, inside the range", 1,
     (bytes(8) + seal(filler(20), 20, 6))[:24], ("TRUNCATED", 0, T_REGION, 0, 0)),
    ("R4", "range at 112 to 131 of a long packet", 2,
     pad(bytes(112) + seal(filler(20), 20, 6), 200), ("WINDOW", 0, T_REGION, 104, 0)),
    ("R5", "as R4 in a 126-byte packet, size ends at 124", 2,
     pad(bytes(112) + seal(filler(20), 20, 6), 126), ("TRUNCATED", 0, T_REGION, 104, 0)),
    ("R6", "as R4 in a 128-byte packet", 2, pad(bytes(112) + seal(filler(20), 20, 6), 128),
     ("TRUNCATED", 0, T_REGION, 104, 0)),

    # Word 2, CHECKSUM against the other kinds
    ("Q1", "REJECT and a wrong checksum", 3, pad(bytes.fromhex("0403aaaa"), 64),
     ("UNKNOWN", 0, T_CHAIN, 0, 0)),
    ("Q2", "select 7 misses, wrong checksum", 3, pad(bytes.fromhex("0407aaaa"), 64),
     ("UNKNOWN", 0, T_CHAIN, 0, 0)),
    ("Q3", "size 0 and CONTINUE", 3, pad(bytes.fromhex("0001"), 64),
     ("NO_PROGRESS", 0, T_CHAIN, 0, 0)),
    ("Q4", "size 0 and DONE, empty range", 3, pad(bytes.fromhex("0002"), 64),
     ("CHECKSUM", 0, T_CHAIN, 0, 0)),
    ("Q5", "size 0 and REJECT", 3, pad(bytes.fromhex("0003"), 64),
     ("UNKNOWN", 0, T_CHAIN, 0, 0)),
    ("Q6", "twelve headers, DONE at step 11", 3, pad(chain([1] * 11 + [2]), 64),
     ("DONE", 48, 12)),
    ("Q7", "twelve headers, CONTINUE at step 11", 3, pad(chain([1] * 12), 64),
     ("DEPTH", 11, T_CHAIN, 44, 11)),
    ("Q8", "CONTINUE at step 11 with a wrong checksum", 3, pad(chain([1] * 12, bad=11), 64),
     ("CHECKSUM", 11, T_CHAIN, 44, 11)),
    ("Q9", "wrong checksum at step 5", 3, pad(chain([1] * 11 + [2], bad=5), 64),
     ("CHECKSUM", 5, T_CHAIN, 20, 5)),
    ("Q10", "DONE at step 11 with a wrong checksum", 3, pad(chain([1] * 11 + [2], bad=11), 64),
     ("CHECKSUM", 11, T_CHAIN, 44, 11)),

    # Word 3, reach 20
    ("N1", "size 10 below the reach, wrong checksum", 4, pad(sized(10, 64, sealed=False), 64),
     ("MALFORMED", 0, T_REACH, 0, 0)),
    ("N2", "size 10 below the reach, valid", 4, pad(sized(10, 64), 64),
     ("MALFORMED", 0, T_REACH, 0, 0)),
    ("N3", "size 20, wrong checksum", 4, pad(flip(sized(20, 64), 100), 64),
     ("CHECKSUM", 0, T_REACH, 0, 0)),
    ("N4", "size 20, valid", 4, pad(sized(20, 64), 64), ("DONE", 20, 1)),

    # Word 5, no checksum
    ("Z1", "wrong checksum, csum_en clear", 5, pad(flip(sized(20, 64), 100), 64),
     ("DONE", 20, 1)),
    ("Z2", "size 200, csum_en clear", 5, pad(bytes([200]), 300), ("DONE", 200, 1)),

    # Word 4, size 20
    ("A1", "all-zero header", 7, bytes(64), ("CHECKSUM", 0, T_FIXED, 0, 0)),
    ("A2", "IPv4 header, valid", 7, pad(IPV4, 64), ("DONE", 20, 1)),
    ("A3", "IPv4 header, checksum 0x0000 where the rest sums to 0xFFFF", 7,
     pad(NEG_ZERO, 64), ("DONE", 20, 1)),
    ("A4", "as A3 with checksum 0xFFFF", 7, pad(NEG_ZERO[:10] + b"\xff\xff" + NEG_ZERO[12:], 64),
     ("DONE", 20, 1)),
    ("A5", "as A3 with the rest summing to 0xFFFE", 7, pad(NEG_ZERO_LOW, 64),
     ("CHECKSUM", 0, T_FIXED, 0, 0)),
    ("A6", "all-ones header", 7, pad(b"\xff" * 20, 64), ("DONE", 20, 1)),
    ("A7", "all-ones header but one zero word", 7, pad(b"\xff" * 18 + b"\0\0", 64),
     ("DONE", 20, 1)),
    ("A8", "one word 0x0001, the rest zero", 7, pad(bytes(19) + b"\x01", 64),
     ("CHECKSUM", 0, T_FIXED, 0, 0)),
]

# Sums that the outcomes above rely on
assert ones_sum(bytes.fromhex("03fefc")) == 0xFFFE
assert ones_sum(bytes.fromhex("03fefc01")) == 0xFFFF
assert ones_sum(b"\xff" * 18 + b"\0\0") == 0xFFFF
assert ones_sum(NEG_ZERO_LOW) == 0xFFFE


def main():
    lines = ["# " + "=" * 77,
             "# csum.pkts : Packets for csum.nwl, header checksum",
             "# " + "=" * 77,
             "# Written by csum_cases.py, which also gives the expected outcomes.",
             ""]
    rows = []
    for label, note, port, data, expect in CASES:
        if expect[0] == "DONE":
            text = f"DONE, end {expect[1]}"
            row = ("NWL_EXC_NONE", 0, 0, 0, expect[1], expect[2])
        else:
            kind, step, head_type, offset, count = expect
            text = f"{kind} at step {step} offset {offset}"
            row = ("NWL_EXC_" + kind, step, head_type, offset, offset, count)
        lines.append(f"# {label} {note}, {len(data)} bytes, {text}")
        lines.append(f"{port} {data.hex()}")
        lines.append("")
        rows.append((label, row))
    with open(os.path.join(HERE, "csum.pkts"), "w") as handle:
        handle.write("\n".join(lines))
    if "--table" in sys.argv:
        for label, (kind, step, head_type, offset, end, count) in rows:
            print(f'  {{ "{label}", {kind}, {step}, 0x{head_type:02x}, {offset}, {end}, '
                  f'{count} }},')


if __name__ == "__main__":
    main()
