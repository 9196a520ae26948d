=====================================
Newlyn-PRS Programming Reference
=====================================

1. Parse Model
==============

A packet is parsed in up to twelve steps, numbered 0 to 11. Each step parses
one header under the control of one microcode word, read from the step's own
table of sixteen words. The parse state of a packet is listed in the following
table.

============  =====  ========================================================
State         Bits   Initial value
============  =====  ========================================================
status        2      ACTIVE, or EXCEPT for RX_ERROR and NO_PROGRAM
index         4      Start index of the port entry
offset        16     Start offset of the port entry (header offset)
key           512    Zero
map           12x16  Zero, with map_count 0
exception     24     None
============  =====  ========================================================

At step ``s`` an ACTIVE packet reads word ``index`` of step ``s``. The word
locates a region of the window, extracts up to eight fields, computes the
transition select and the header size, and names up to four key writes. The
select and the header type are matched against the transition table of step
``s``, which gives the action. A packet that is DONE or EXCEPT passes through
the remaining steps unchanged. Every packet takes the same time through the
steps, whatever its depth or exception.

The window is 128 bytes. ``winlen`` is the number of window bytes received, 1
to 128, and ``long`` says that the packet has more than 128 bytes. A window
byte ``p`` is available when ``p < winlen``.

2. Step Semantics
=================

2.1 Region
----------

The region is the 64 bytes of the window starting at byte ``offset +
region_off``. Region byte ``j`` is window byte ``offset + region_off + j`` and
is available when that byte is available. An unavailable region byte reads as
zero.

2.2 Fields
----------

Field ``k`` is enabled by its ``en`` bit. Its bit offset ``b`` (0 to 511) counts
from the most significant bit of region byte 0, in network order, and its width
``w`` is ``width_m1 + 1`` (1 to 32). The field value is region bits ``b`` to
``b + w - 1``, right-aligned, with bit ``b`` most significant. Bits past region
bit 511 read as zero and are never unavailable. A disabled field has value 0.

An enabled field touches region bytes ``floor(b/8)`` to
``floor((b+w-1)/8)``, limited to byte 63. Its reach is ``region_off +
ceil((b+w)/8)`` bytes from the header offset. A field with ``look`` set is a
look-ahead field and has no reach.

2.3 Operators
-------------

Each of the three pipelines ``P0`` to ``P2`` takes five 32-bit operands
``a0`` to ``a4`` from its operand selectors and computes
``(((a0 op1 a1) op2 a2) op3 a3) op4 a4``. The operand sources are listed in the
following table.

=====  ========  ====================================================
Code   Name      Value
=====  ========  ====================================================
0-7    F0-F7     Field 0 to 7
8      C0        Constant 0, zero-extended
9      C1        Constant 1, zero-extended
10     C2        Constant 2, zero-extended
11     C01       {C1, C0}
12     ZERO      0
13     OFFSET    Header offset, 16 bits, zero-extended
14     WINLEN    ``winlen``, 1 to 128
15     PORT      Port of the packet
=====  ========  ====================================================

The operations on ``x op y`` are listed in the following table. All are
unsigned and modulo 2^32.

=====  ======  ======================================
Code   Name    Result
=====  ======  ======================================
0      PASS    x
1      ADD     x + y
2      SUB     x - y
3      AND     x & y
4      OR      x | y
5      XOR     x ^ y
6      SHL     x << y[4:0]
7      SHR     x >> y[4:0], logical
8      EQ      1 if x == y, else 0
9      NE      1 if x != y, else 0
10     LT      1 if x < y, else 0
11     GE      1 if x >= y, else 0
12-15  -       Illegal, computed as PASS
=====  ======  ======================================

2.4 Select and Size
-------------------

The transition select and the header size are each chosen by a 3-bit source,
listed in the following table.

=====  =====  ======================================================
Code   Name   Value
=====  =====  ======================================================
0      P0     Result of pipeline 0
1      P1     Result of pipeline 1
2      P2     Result of pipeline 2
3      CONST  C0 zero-extended for the select, C1 for the size
4      ITE    P1 if P0 is not zero, else P2
5-7    -      Illegal, value 0
=====  =====  ======================================================

The size is the header length in bytes, a 32-bit value. The next offset is
``offset + size``, computed at full width and saturated at 65535.

2.5 Transitions
---------------

The transition key is ``{type[7:0], select[31:0]}``, with the word's header
type in the upper 8 bits. Entry ``e`` matches when it is valid and ``((key ^
value) & mask) == 0``. The lowest matching entry wins. Its action is
CONTINUE, DONE or REJECT. No match, and the illegal action code 3, act as
REJECT.

2.6 Key Writes
--------------

Key write ``w`` is enabled by its ``en`` bit and writes ``n = count_m1 + 1``
bytes at key byte ``key_off``. Key bytes past 63 are not written. A value
write (``copy`` clear) takes the 32-bit value named by the low four bits of
``src`` and writes its ``n`` least significant bytes, most significant first,
so key byte ``key_off + i`` gets value bits ``[8(n-1-i)+7 : 8(n-1-i)]``. For a
value write ``n`` is limited to 4 and only ``count_m1[1:0]`` is used. The value
sources are listed in the following table.

=====  ========  ===========================
Code   Name      Value
=====  ========  ===========================
0-7    F0-F7     Field 0 to 7
8-10   P0-P2     Pipeline results
11     C0        Constant 0
12     C1        Constant 1
13     C2        Constant 2
14     C01       {C1, C0}
15     -         Illegal, value 0
=====  ========  ===========================

A copy write (``copy`` set) copies region bytes ``src`` to ``src + n - 1`` (1
to 16 bytes) to key bytes ``key_off`` onwards. Region bytes past 63 read as
zero and are never unavailable. A copy touches the region bytes it reads and
its reach is ``region_off + src + n``. Writes apply in order 0 to 3, so a
later write overrides an earlier one, and a later step overrides an earlier
step.

2.7 Outcome of a Step
---------------------

When the step raises no exception (section 5):

* its key writes are applied;
* if ``map_en`` is set, entry ``map_count`` of the map gets ``{type,
  offset[7:0]}`` and ``map_count`` increments, so the valid entries are always
  the first ones;
* ``offset`` becomes the next offset;
* on CONTINUE, ``index`` becomes the entry's next index and the packet stays
  ACTIVE; on DONE the packet becomes DONE.

When it raises an exception, the step's key writes and map entry are
discarded, ``offset`` is unchanged, and the packet becomes EXCEPT with the
record {kind, step, type, offset}. The type is the word's header type, or 0
when the word is not valid. The result's end offset is the final ``offset``.

3. Microcode Word
=================

A word has 384 bits. Its fields are listed in the following table, with bit 0
the least significant bit. Reserved bits must be zero.

=========  ===========  ==============================================
Bits       Name         Meaning
=========  ===========  ==============================================
0          valid        Word is valid
8:1        type         Header type
14:9       region_off   Region offset in bytes, 0 to 63
15         map_en       Record the header in the map
16         csum_en      Header checksum, must be zero in this release
19:17      sel_src      Select source (section 2.4)
22:20      size_src     Size source (section 2.4)
150:23     ext[0:7]     Field ``k`` at bits 23 + 16k, layout below
258:151    pipe[0:2]    Pipeline ``p`` at bits 151 + 36p, layout below
330:259    kw[0:3]      Key write ``w`` at bits 259 + 18w, layout below
346:331    c0           Constant 0
362:347    c1           Constant 1
378:363    c2           Constant 2
383:379    -            Reserved
=========  ===========  ==============================================

The field, pipeline and key write layouts are given in the following table,
with bit positions relative to the start of each.

==========  =========  ===========  ==========================================
Section     Bits       Name         Meaning
==========  =========  ===========  ==========================================
Field       0          en           Field enabled
Field       1          look         Look-ahead field
Field       10:2       bit_off      Bit offset, 0 to 511
Field       15:11      width_m1     Width minus one, 0 to 31
Pipeline    19:0       opnd[0:4]    Operand selector ``a_i`` at bits 4i
Pipeline    35:20      op[1:4]      Operation ``op_i`` at bits 20 + 4(i-1)
Key write   0          en           Write enabled
Key write   1          copy         0 value write, 1 region copy
Key write   7:2        src          Value source, or first region byte
Key write   13:8       key_off      Key byte offset, 0 to 63
Key write   17:14      count_m1     Bytes minus one
==========  =========  ===========  ==========================================

4. Transition and Port Entries
==============================

A transition entry has 87 bits and a port start entry has 13, laid out as in
the following table.

==========  =======  ============  ==============================================
Entry       Bits     Name          Meaning
==========  =======  ============  ==============================================
Transition  0        valid         Entry is valid
Transition  2:1      action        0 CONTINUE, 1 DONE, 2 REJECT, 3 illegal
Transition  6:3      next_index    Microcode index at the next step
Transition  46:7     value         {type[7:0], select[31:0]}
Transition  86:47    mask          1 where the key bit must equal the value bit
Port        0        valid         Port is configured
Port        4:1      start_index   Microcode index at step 0
Port        12:5     start_offset  First header offset, 0 to 255
==========  =======  ============  ==============================================

5. Exceptions
=============

A step raises at most one exception, the first that applies in the following
table. Kinds RX_ERROR and NO_PROGRAM are raised before step 0 (interface
specification, section 3.3), and ECC and CHECKSUM are not raised in this
release.

=====  ===========  =============================================================
Kind   Name         Raised when
=====  ===========  =============================================================
3      ECC          The word read has an uncorrectable error
4      UNKNOWN      The word is not valid
5      TRUNCATED    The packet is not long, and an enabled field or copy touches an
                    unavailable region byte, or offset + size > winlen
6      WINDOW       The packet is long, and the header offset is above 127 or an
                    enabled field or copy touches an unavailable region byte
4      UNKNOWN      No transition entry matches, or the action is REJECT
7      MALFORMED    The size is smaller than the largest reach of the step
8      NO_PROGRESS  The size is zero and the action is CONTINUE
9      CHECKSUM     The enabled header checksum fails
10     DEPTH        The action is CONTINUE at step 11
=====  ===========  =============================================================

Note that UNKNOWN appears twice. An invalid word is reported ahead of
TRUNCATED and WINDOW, whereas a transition miss or REJECT is reported after
them, so that a select built from bytes that were never received does not
hide the truncation.

6. Program Text Format
======================

Programs are written as text and turned into the binary table image by the C
reader ``dv/model/nwl_prog.c``. The format is given in section 6 of this
document by the reader's own rules.
