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
whose fourth segment is not an end segment is long, even when a later start
ends its packet there. A window byte ``p`` is available when ``p < winlen``.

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

A word can make one of its fields a strided field, which gathers one bit from
each element of a stack of ``S``-byte elements. ``stride`` (section 3) gives
``S``: code 1 is 2 bytes, 2 is 4 bytes and 3 is 8 bytes, and code 0 makes no
field strided, in which case ``stride_field`` is ignored. Otherwise field ``k
= stride_field`` is strided, and bit ``i`` of its value, with bit 0 the least
significant, is region bit ``b + 8Si`` for ``i`` from 0 to ``w - 1``. Value
bits ``w`` to 31 are zero. The strided value takes the place of the field's
value wherever the field is used, as an operand and as the source of a value
key write alike. A strided field that is not enabled has value 0.

A strided field touches no byte. It has no reach, whether or not ``look`` is
set, and never raises TRUNCATED or WINDOW. A gathered bit of an unavailable
region byte reads as zero, as does a bit past region bit 511. A program must
therefore not rely on the gathered bit of an element that is not received. The
standard program (section 7.5) caps its count below the last gathered element
and reads the first element of the next step with an ordinary field, so that
an element that was not received raises TRUNCATED or WINDOW there.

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
12     CTZ     Trailing zero bits of x | y, 32 if both are 0
13-15  -       Illegal, computed as PASS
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

2.7 Header Checksum
-------------------

When ``csum_en`` is set, the step checks the ones' complement checksum of
region bytes 0 to ``size - 1``, where ``size`` is the header size of section
2.4. The bytes are taken as 16-bit words in network order, region byte
``2i`` in bits 15:8 of word ``i`` and byte ``2i + 1`` in bits 7:0, and an odd
size adds one zero byte after the last. The words are added with end-around
carry, and the checksum passes when the sum is 0xFFFF. An empty range, a
zero size, has the sum 0 and fails, and so does a header of all zero bytes.

The checksum range is limited to the 64-byte region. The bytes of the range
up to region byte 63 must be available, or TRUNCATED or WINDOW is raised as
for a field (section 5). A size above 64 with ``csum_en`` set cannot be
checked and raises CHECKSUM. A partial sum is never taken. A step without
``csum_en`` computes nothing and raises no CHECKSUM.

2.8 Outcome of a Step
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
when the word is not valid or has an uncorrectable error (ECC). The result's end offset is the final ``offset``.

3. Microcode Word
=================

A word has 384 bits. Its fields are listed in the following table, with bit 0
the least significant bit.

=========  ============  ==============================================
Bits       Name          Meaning
=========  ============  ==============================================
0          valid         Word is valid
8:1        type          Header type
14:9       region_off    Region offset in bytes, 0 to 63
15         map_en        Record the header in the map
16         csum_en       Check the header checksum (section 2.7)
19:17      sel_src       Select source (section 2.4)
22:20      size_src      Size source (section 2.4)
150:23     ext[0:7]      Field ``k`` at bits 23 + 16k, layout below
258:151    pipe[0:2]     Pipeline ``p`` at bits 151 + 36p, layout below
330:259    kw[0:3]       Key write ``w`` at bits 259 + 18w, layout below
346:331    c0            Constant 0
362:347    c1            Constant 1
378:363    c2            Constant 2
381:379    stride_field  Field made strided, 0 to 7 (section 2.2)
383:382    stride        0 none, 1 two bytes, 2 four bytes, 3 eight bytes
=========  ============  ==============================================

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

3.1 Stored Word
---------------

A word is stored as six chunks of 64 data bits, each with an 8-bit SECDED
code, 432 bits in all. Chunk ``c`` holds word bits ``64c`` to ``64c + 63``. In
the stored word, its data bits are at ``72c`` to ``72c + 63`` and its code
bits at ``72c + 64`` to ``72c + 71``. The code is written by the block on
every microcode write, so software sees only the 384-bit word.

The code is a Hsiao (72, 64) code. Code bit ``j`` is the exclusive OR of the
data bits ``i`` whose column ``h(i)`` has bit ``j`` set. The columns of data
bits 0 to 55 are the 56 eight-bit values of weight three in increasing order
(0x07, 0x0B, 0x0D, 0x0E, 0x13 and so on), and those of data bits 56 to 63
are the first eight values of weight five in increasing order (0x1F, 0x2F,
0x37, 0x3B, 0x3D, 0x3E, 0x4F, 0x57). Code bit ``j`` has the column ``1 << j``.
A read computes the syndrome, the stored code XOR the code of the stored
data. A zero syndrome is no error. A syndrome equal to a column is a
single-bit error in that bit, which is corrected. Any other syndrome is an
uncorrectable error, which includes every double-bit error, since every
column has odd weight.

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
table. Kinds RX_ERROR (1) and NO_PROGRAM (2) are raised before step 0
(Interface Specification, section 3.3).

=====  ===========  =============================================================
Kind   Name         Raised when
=====  ===========  =============================================================
3      ECC          The word read has an uncorrectable error
4      UNKNOWN      The word is not valid
5      TRUNCATED    The packet is not long, and an enabled field that is not
                    strided or a copy touches an unavailable region byte, or offset
                    + size > winlen, or the checksum range (section 2.7) touches an
                    unavailable region byte
6      WINDOW       The packet is long, and the header offset is above 127, or an
                    enabled field that is not strided or a copy touches an
                    unavailable region byte, or the checksum range touches an
                    unavailable region byte
4      UNKNOWN      No transition entry matches, or the action is REJECT
7      MALFORMED    The size is smaller than the largest reach of the step
8      NO_PROGRESS  The size is zero and the action is CONTINUE
9      CHECKSUM     ``csum_en`` is set, and the checksum sum is not 0xFFFF or the
                    size is above 64
10     DEPTH        The action is CONTINUE at step 11
=====  ===========  =============================================================

Note that UNKNOWN appears twice. An invalid word is reported ahead of
TRUNCATED and WINDOW, whereas a transition miss or REJECT is reported after
them, so that a select built from bytes that were never received does not
hide the truncation.

6. Program Text Format
======================

Programs are written by hand as text and turned into the binary table image of
one bank by the C reader ``dv/model/nwl_prog.c``. There is no compiler. Every
field of sections 3 and 4 is named, and a raw form gives any entry in hex, so
that illegal encodings can be written too.

6.1 Lines
---------

Each line holds one statement. A ``#`` starts a comment that runs to the end
of the line, and blank lines are ignored. Numbers are decimal or hex with a
``0x`` prefix, and the digits of a hex number may be grouped with underscores.
Keywords are lower case and names are upper case, as in sections 2 to 4. The
statements are listed in the following table, where brackets mark optional
parts.

=====================================================  ==========================================
Statement                                              Writes
=====================================================  ==========================================
``port PORTS [index N] [offset N] [valid F]``          Port start entries
``word STEPS INDEX [KEYWORD VALUE]...``                Microcode word, opened for the lines below
``field K bit B width W [look F] [en F] [stride S]``   Field ``K`` of the open word
``pipe P A0 [OP1 A1 [OP2 A2 [OP3 A3 [OP4 A4]]]]``      Pipeline ``P`` of the open word
``key W value SOURCE at OFFSET bytes N``               Key write ``W`` of the open word, value
``key W copy BYTE at OFFSET bytes N``                  Key write ``W`` of the open word, copy
``tran STEPS ENTRY action ACTION [KEYWORD VALUE]...``  Transition entries
``raw word STEPS INDEX HEX``                           Microcode word in hex
``raw tran STEPS ENTRY HEX``                           Transition entries in hex
``raw port PORTS HEX``                                 Port start entries in hex
=====================================================  ==========================================

``STEPS`` is a step number or a range such as ``1-3``, and the statement
writes the same entry at every step of the range. ``PORTS`` works the same way
for ports. ``F`` is 0 or 1. Keyword and value pairs may come in any order, and
each keyword may be given once. Anything not given is zero, with the
exceptions stated below. Entries that the program does not write are zero and
therefore not valid.

6.2 Microcode Words
-------------------

A ``word`` line sets ``valid`` to 1 unless it gives ``valid 0``. It opens the
word, and the ``field``, ``pipe`` and ``key`` lines that follow fill it in
until the next ``port``, ``word``, ``tran`` or ``raw`` line. The keywords of a
``word`` line are listed in the following table.

==========  ======================================  =========================
Keyword     Value                                   Word field (section 3)
==========  ======================================  =========================
valid       0 or 1, default 1                       valid
type        0 to 255                                type
region      0 to 63                                 region_off
map         0 or 1                                  map_en
csum        0 or 1                                  csum_en
sel         P0, P1, P2, CONST, ITE, or code 0 to 7  sel_src
size        P0, P1, P2, CONST, ITE, or code 0 to 7  size_src
c0, c1, c2  0 to 0xFFFF                             c0, c1, c2
==========  ======================================  =========================

A ``field`` line must give ``bit`` (0 to 511) and ``width`` (1 to 32, stored
as ``width_m1``). Its ``en`` bit is 1 unless ``en 0`` is given. ``stride``
takes the element size in bytes, 2, 4 or 8, and makes the field the word's
strided field, so the reader sets ``stride_field`` to ``K`` and ``stride`` to
code 1, 2 or 3. A second ``field`` line with ``stride`` in the same word is an
error. A word with no strided field has ``stride`` and ``stride_field`` zero.

A ``pipe`` line lists the operand of ``a0`` and then up to four pairs of an
operation and an operand. Operands are named as in the operand table of
section 2.3 (F0 to F7, C0, C1, C2, C01, ZERO, OFFSET, WINLEN, PORT), and
operations as in the operation table (PASS, ADD, SUB, AND, OR, XOR, SHL, SHR,
EQ, NE, LT, GE, CTZ). Either may also be given as its code, 0 to 15. Pairs left out
are zero, which is PASS with operand F0, so ``pipe 0 F2`` makes ``P0`` equal
to field 2.

A value ``key`` line names its source as in the value source table of section
2.6 (F0 to F7, P0 to P2, C0, C1, C2, C01) or gives the 6-bit ``src`` as a
number, 0 to 63. It writes 1 to 4 bytes. A copy ``key`` line gives the first
region byte, 0 to 63, and copies 1 to 16 bytes. Both must give ``at``, the key
byte offset, 0 to 63. The reader stores ``bytes`` minus one in ``count_m1``.

6.3 Transition Entries
----------------------

A ``tran`` line must give ``action``, one of CONTINUE, DONE and REJECT or the
code 0 to 3. The other keywords are listed in the following table.

==========  ========================================================
Keyword     Value
==========  ========================================================
valid       0 or 1, default 1
type        Header type to match, 0 to 255
tmask       Mask of the type, 0 to 0xFF
select      Select to match, 0 to 0xFFFFFFFF
smask       Mask of the select, 0 to 0xFFFFFFFF
next        Next index, 0 to 15
==========  ========================================================

A type given without ``tmask`` is matched exactly, as is a select given
without ``smask``. A type or select that is not given is not compared, because
its value and mask are zero.

6.4 Port Entries
----------------

A ``port`` line sets ``valid`` to 1 unless it gives ``valid 0``. Its
``index`` (0 to 15) and ``offset`` (0 to 255) are the start index and the
start offset.

6.5 Raw Entries
---------------

A ``raw`` line gives a whole entry as one hex number, most significant digit
first, so the last digit holds bits 3 to 0. The number must fit the entry,
which is 384 bits for a word, 87 bits for a transition and 13 bits for a port.
The reader adds nothing, so a raw word is valid only if its bit 0 is set.

6.6 Errors
----------

The reader rejects the whole program and loads nothing when any line is in
error. It reports the file name and line number of the first error. A line is
in error when it has an unknown statement, keyword or name, a missing or
malformed value, a value out of range, a keyword given twice, a required
keyword left out, or a ``field``, ``pipe`` or ``key`` line with no open word or
with a number already used in that word. An entry written twice, by a range or
by a raw line, is also an error.

6.7 Example
-----------

The following lines program an Ethernet header at step 0. The word selects on
the EtherType, writes it to key bytes 0 and 1, and continues to word 2 of step
1 for IPv4. Any other EtherType misses and is rejected as UNKNOWN.

.. code-block:: text

   port 0-7 index 0 offset 0

   word 0 0 type 0x01 map 1 sel P0 size CONST c1 14
     field 0 bit 96 width 16                # EtherType
     pipe 0 F0
     key 0 value F0 at 0 bytes 2

   tran 0 0 type 0x01 select 0x0800 action CONTINUE next 2

6.8 Loading
-----------

The image of a bank is loaded through the staging registers of the interface
specification, section 5.4, into the shadow bank. Every entry of the bank is
written, including entries that the program leaves zero, in the order of the
following table. Each entry is written as DATA0 onwards, then CMD with BANK
set to the bank loaded and WRITE 1.

==========  =====================================  =============  ==============
Table       Order                                  DATA written   APB writes
==========  =====================================  =============  ==============
Microcode   Step 0 to 11, index 0 to 15 in a step  DATA0-DATA11   2496
Transition  Step 0 to 11, entry 0 to 31 in a step  DATA0-DATA2    1536
Port        Port 0 to 7                            DATA0          16
==========  =====================================  =============  ==============

Each DATA register written carries all 32 bits of its part of the entry, with
the unused bits zero, so the bank holds exactly the image of section 8.1. A
change to a loaded bank writes only the entries that differ, in the same
order and form. The 4048 writes neither check nor commit the bank (section
8.3) and do not set PARSE_EN.

6.9 Packet Case Files
---------------------

Directed packets are kept in case files, ``dv/tests/cases/*.pkts``, next to
their programs. A ``#`` starts a comment and blank lines are ignored. Each
other line holds one packet as its port, a single digit 0 to 7, and the whole
packet as one hex string with no spaces. The string has an even number of
digits and gives 1 to 2048 bytes, and the packet length is its number of
bytes. A case file with no packet is rejected.

7. Standard Program
===================

The standard program, ``dv/tests/cases/std.nwl``, parses Ethernet with VLAN
and MPLS stacks, ARP, IPv4 with options, IPv6 with extension headers, AH,
TCP, UDP, ICMP, ICMPv6, RTP and VXLAN from the tables alone, and checks the
IPv4 header checksum. Every step 0 to
11 holds the same sixteen words and the same transition entries, so a header
is parsed by the same word at whatever depth it appears, and a stack is
limited only by the twelve steps. All eight ports start at word 0 (Ethernet)
with offset 0.

7.1 Header Types
----------------

The words, their header types and their header sizes are listed in the
following table. The word index is the ``next`` index of the transition
entries. Every word has ``map_en`` set, so each parsed header gets a map
entry ``{type, offset[7:0]}`` in parse order.

=====  ======  =========================  ===============================  =====
Index  Type    Header                     Size in bytes                    Reach
=====  ======  =========================  ===============================  =====
0      0x10    Ethernet II                14                               14
1      0x11    VLAN tag, 802.1Q/802.1ad   4                                4
2      0x12    MPLS labels                4 to 60, section 7.5             3
3      0x13    ARP                        8 + 2 x (hlen + plen)            8
4      0x20    IPv4                       IHL x 4                          20
5      0x28    IPv6                       40                               40
6      0x29    Hop-by-Hop Options         (length + 1) x 8                 2
7      0x2A    Routing                    (length + 1) x 8                 2
8      0x2B    Destination Options        (length + 1) x 8                 2
9      0x2C    IPv6 Fragment              8                                4
10     0x2D    Authentication Header      (length + 2) x 4                 8
11     0x30    TCP                        data offset x 4                  20
12     0x31    UDP                        8                                4
13     0x32    ICMP and ICMPv6            8                                2
14     0x33    RTP                        12 + 4 x CC                      12
15     0x34    VXLAN                      8                                7
=====  ======  =========================  ===============================  =====

The types are grouped so that one entry serves several words: 0x10 and 0x11
share the EtherType entries under type mask 0xFE, and 0x28 to 0x2D share the
next header entries under type mask 0xF8.

The reach sets the smallest legal size of a header (section 5, MALFORMED).
The IPv4 word copies the addresses from bytes 12 to 19, so an IHL below 5
fails as MALFORMED. The IPv4 word is the only word with ``csum_en`` set, so
the header checksum is checked over the whole header, options included, at
every depth, and therefore also on the inner header after VXLAN. An IHL
below 5 fails as MALFORMED before the checksum is considered. The TCP word
reads the urgent pointer at bytes 18 and 19 for its reach only, so a data
offset below 5 fails in the same way. The MPLS word reads the first label's S
bit, TTL and the payload nibble after the label as one look-ahead field, which
adds nothing to the reach but must be available: a bottom label that ends the
packet raises TRUNCATED, and one that ends at window byte 128 of a long packet
raises WINDOW.

7.2 Select and Size
-------------------

Each word forms its select and size as listed in the following table. Field
names are those of the protocol headers, and ``!=`` is the NE operation.

=====  ============  ==============================================  ========================
Index  Header        Select                                          Size
=====  ============  ==============================================  ========================
0      Ethernet      EtherType                                       CONST 14
1      VLAN tag      EtherType                                       CONST 4
2      MPLS          {S, TTL, payload nibble} of the first label     Section 7.5
3      ARP           CONST 1                                         ((hlen + plen) << 1) + 8
4      IPv4          ((fragment offset != 0) << 8) | protocol        IHL << 2
5      IPv6          next header                                     CONST 40
6-8    Options       next header                                     (length + 1) << 3
9      Fragment      ((fragment offset != 0) << 8) | next header     CONST 8
10     AH            next header                                     (length + 2) << 2
11     TCP           CONST 2                                         data offset << 2
12     UDP           ITE, see below                                  CONST 8
13     ICMP          CONST 0                                         CONST 8
14     RTP           version                                         (CC << 2) + 12
15     VXLAN         CONST 0                                         CONST 8
=====  ============  ==============================================  ========================

The UDP word holds the RTP port range in its constants: the range starts at
``c0`` (16384) and is ``c2`` ports wide (16384), so ports 16384 to 32767 are
RTP. The pipelines compute the following values from the destination port
``d``.

* ``P0 = (d - c0) < c2``, which is 1 inside the range.
* ``P1 = d - c0 - c2``, which is negative inside the range, with bits 31 to
  16 set.
* ``P2 = d``, below 0x10000.

The select is ``P1`` inside the range and the destination port outside it,
so no port can be taken for RTP. The range can be moved by rewriting ``c0``
and ``c2`` of word 12 alone. A VXLAN port inside the RTP range is parsed as
RTP.

7.3 Transition Entries
----------------------

The transition entries are listed in the following table. Entries 0 to 29 are
written at every step, and entries 30 and 31 are left invalid. A select
given without a mask is compared on all 32 bits.

=====  =====================  ===================  ========  =====
Entry  Type / mask            Select / mask        Action    Next
=====  =====================  ===================  ========  =====
0      0x10 / 0xFE            0x8100               CONTINUE  1
1      0x10 / 0xFE            0x88A8               CONTINUE  1
2      0x10 / 0xFE            0x8847               CONTINUE  2
3      0x10 / 0xFE            0x8848               CONTINUE  2
4      0x10 / 0xFE            0x0800               CONTINUE  4
5      0x10 / 0xFE            0x86DD               CONTINUE  5
6      0x10 / 0xFE            0x0806               CONTINUE  3
7      0x12                   0x0000 / 0x1000      CONTINUE  2
8      0x12                   0x1004 / 0x100F      CONTINUE  4
9      0x12                   0x1006 / 0x100F      CONTINUE  5
10     0x20                   0x100 / 0x100        DONE      -
11     0x20                   6                    CONTINUE  11
12     0x20                   17                   CONTINUE  12
13     0x20                   1                    CONTINUE  13
14     0x20                   51                   CONTINUE  10
15     0x28 / 0xF8            0x100 / 0x100        DONE      -
16     0x28 / 0xF8            0                    CONTINUE  6
17     0x28 / 0xF8            43                   CONTINUE  7
18     0x28 / 0xF8            60                   CONTINUE  8
19     0x28 / 0xF8            44                   CONTINUE  9
20     0x28 / 0xF8            51                   CONTINUE  10
21     0x28 / 0xF8            6                    CONTINUE  11
22     0x28 / 0xF8            17                   CONTINUE  12
23     0x28 / 0xF8            58                   CONTINUE  13
24     0x31                   0xFFFF0000 / same    CONTINUE  14
25     0x31                   4789                 CONTINUE  15
26     0x33                   2                    DONE      -
27     0x33                   not compared         REJECT    -
28     0x34                   not compared         CONTINUE  0
29     not compared           not compared         DONE      -
=====  =====================  ===================  ========  =====

Entry 29 ends the parse for every header and select that no earlier entry
takes, such as an unknown EtherType, an MPLS payload nibble other than 4 and
6, IPv6 next header 59, and the headers that end a stack (ARP, TCP, ICMP).
Entries 10 and 15 come ahead of the protocol entries, so a non-first IPv4 or
IPv6 fragment ends the parse at the fragmented header without reading L4.
AH uses the IPv6 next header entries after IPv4 too, so ICMP (protocol 1)
after AH ends the parse at AH.

7.4 Outcomes
------------

The parse ends in DONE at the last header of a supported stack, with the end
offset at the end of that header. The following table lists the other
outcomes that the program produces on its own.

============  ==============================================================
Outcome       Raised when
============  ==============================================================
UNKNOWN       The RTP version is not 2
MALFORMED     The IPv4 IHL or the TCP data offset is below 5
CHECKSUM      The IPv4 header checksum is wrong, including a checksum field
              of zero in a header that needs another value
DEPTH         A header at step 11 continues, such as an MPLS step that does
              not reach the bottom label or an eleventh VLAN tag
TRUNCATED     A short packet ends inside a header, inside the label stack,
              or inside the look-ahead nibble after the bottom label
WINDOW        A header of a long packet starts past byte 127, a field or
              copy reads past byte 127, or an IPv4 header ends past byte 127
============  ==============================================================

Note that the size of a header may run past the window without an exception
when the packet is long, for example an RTP header with fifteen CSRCs at
offset 82, which ends at 154. The IPv4 header is the exception, because its
checksum range must lie in the window.

7.5 Label Stacks
----------------

One MPLS word parses a stack of any depth, several labels per step. It reads
four fields, listed in the following table, with bit offsets counted from the
first label of the step.

=====  ==========  =====  =====  ===========================================
Field  Bits        Width  Kind   Content
=====  ==========  =====  =====  ===========================================
F0     55 + 32i    15     S = 4  Strided, the S bits of labels 1 to 15
F1     23 to 35    13     look   S, TTL and payload nibble of the first label
F2     0 to 19     20     plain  Label of the first label, keyed
F3     23          1      plain  S bit of the first label
=====  ==========  =====  =====  ===========================================

The select is F1, so the entries of section 7.3 match S and the payload
nibble and ignore the TTL. The size is ``4 x (CTZ((F0 | 1 << 14) | F3) +
1)`` bytes. When the first label is the bottom label, F3 is 1 and the size is
4, and the nibble chooses IPv4 or IPv6 as for a single label. Otherwise the
size covers every label above the first bottom label, at most 15, and entry 7
runs the same word again at the next step, where the bottom label comes
first unless more than 15 labels remain. A stack of ``D`` labels therefore
takes ``1 + ceil((D - 1) / 15)`` steps, each with one map entry at its first
label, and the bottom label is parsed alone in the last of them. The last MPLS
step keys the bottom label, because a later key write overrides an earlier
one.

A packet that ends inside the stack raises TRUNCATED on the size, because its
unreceived S bits read as zero. A stack that runs past byte 127 of a long
packet raises WINDOW at the first step whose first label, or the byte after
it, is not received, because F1 must be available.

7.6 Key Layout
--------------

The key bytes are listed in the following table. Every header writes its own
slots, so a slot holds the field of the last header that wrote it.

=====  ====================================  ======================================
Bytes  Content                               Written by
=====  ====================================  ======================================
0-5    Destination MAC                       Ethernet
6-11   Source MAC                            Ethernet
12-13  EtherType                             Ethernet, VLAN tag
14-15  VLAN ID                               VLAN tag
16-18  MPLS label                            MPLS
19     IP protocol or next header            IPv4, IPv6, options, Fragment, AH
20-35  Source address (IPv4 in 20-23)        IPv4, IPv6
36-51  Destination address (IPv4 in 36-39)   IPv4, IPv6
52-55  Source and destination port           TCP, UDP
52-53  Type and code, or operation           ICMP, ARP
56     Flags, or marker and payload type     TCP, RTP
57-59  VNI                                   VXLAN
60-63  SPI, or SSRC                          AH, RTP
=====  ====================================  ======================================

The key therefore holds the innermost tag of a VLAN stack, the bottom label
of an MPLS stack and the upper-layer protocol at the end of an IPv6 chain.
The ARP addresses are not in the key because their position depends on hlen
and plen, and a fixed copy would make a short ARP header MALFORMED.

After VXLAN the inner headers write the same slots as the outer ones, so the
inner MACs, addresses and ports replace the outer ones. A slot that the
inner stack does not write keeps its outer value. The VNI, an outer VLAN ID
or MPLS label, and bytes 24 to 35 and 40 to 51 of an outer IPv6 address under
an inner IPv4 header all stay in the key. A consumer that must tell the two
cases apart can read the header map, which lists the VXLAN header.

7.7 Header Map
--------------

The following table gives the map of some complete stacks, as ``type@offset``
entries in map order.

==========================================  ====================================================
Stack                                       Map
==========================================  ====================================================
Ethernet, IPv4, TCP                         0x10@0 0x20@14 0x30@34
Ethernet, 802.1ad, 802.1Q, IPv6, TCP        0x10@0 0x11@14 0x11@18 0x28@22 0x30@62
Ethernet, 3 labels, IPv6                    0x10@0 0x12@14 0x12@22 0x28@26
Ethernet, 20 labels, IPv4                   0x10@0 0x12@14 0x12@74 0x12@90 0x20@94
Ethernet, IPv6, Fragment (offset not 0)     0x10@0 0x28@14 0x2C@54
Ethernet, IPv4, UDP, RTP                    0x10@0 0x20@14 0x31@34 0x33@42
VXLAN over IPv4, inner VLAN, IPv4 and TCP   0x10@0 0x20@14 0x31@34 0x34@42 0x10@50 0x11@64
                                            0x20@68 0x30@88
==========================================  ====================================================

8. Table Replacement
====================

Tables are replaced under traffic by writing the shadow bank, checking it and
committing it (interface specification, sections 5.4 to 5.8). This section
gives the image that the check reads, its CRC, the rules that the check
applies and the procedure that software follows.

8.1 Image and CRC
-----------------

The image of a bank is the sequence of its 584 entries in the order of the
following table.

=====  ==========  =====================================  =======
Order  Table       Entries                                Count
=====  ==========  =====================================  =======
1      Port        Port 0 to 7                            8
2      Microcode   Step 0, index 0 to 15                  16
3      Transition  Step 0, entry 0 to 31                  32
4      Microcode   Step 1, index 0 to 15, and so on to    ...
                   step 11, each step's words followed
                   by its transition entries
=====  ==========  =====================================  =======

Each entry is taken as 48 bytes: the twelve staging words DATA0 to DATA11 that
a write of the entry would use, with every bit above the entry's own bits
zero, each word least significant byte first. Entry bit ``b`` is therefore
bit ``b mod 8`` of byte ``b/8``. The image is 28,032 bytes. Its CRC is the
CRC-32 of IEEE 802.3 over these bytes: polynomial 0x04C11DB7, reflected input
and output, initial value 0xFFFFFFFF and final XOR 0xFFFFFFFF, the same as
``crc32`` of zlib. Because the input is reflected, the CRC takes the entry
bits in the order 0, 1, 2 and so on.

Reset clears the valid bit of every transition entry and keeps the rest of
the tables. The image includes the unused bits of invalid entries, so
software writes every entry of the bank, as the loader does, before its
first check after reset.

8.2 Consistency Rules
---------------------

The check applies the rules in the following table. Rules 2 to 6 apply to
every valid microcode word of the bank, whether or not it is reachable, and
rule 7 to every valid transition entry. Rule 9 applies to every valid
microcode word, like rules 2 to 6. Invalid entries are only part of the
CRC.

=====  =========  ================================================================
Rule   Name       Fails when
=====  =========  ================================================================
1      REACH      A microcode word that is reachable at its step is not valid
2      EXTRACT    An enabled field has ``bit_off + width_m1 + 1 > 512``
3      COPY       An enabled copy write has ``src + count_m1 + 1 > 64``
4      KEY        An enabled key write has ``key_off + n > 64``, with ``n =
                  count_m1 + 1`` for a copy and ``count_m1[1:0] + 1`` for a value
5      OPCODE     Any of the twelve opcodes of the word is 13 to 15
6      SOURCE     ``sel_src`` or ``size_src`` is 5 to 7, or an enabled value write
                  has a 6-bit ``src`` above 14
7      ACTION     The action code is 3
8      ECC        The stored word has an uncorrectable error (section 3.1)
9      STRIDE     ``stride`` is not 0, and field ``stride_field`` is not enabled,
                  or its last gathered bit ``bit_off + 8S x width_m1`` is above 511
=====  =========  ================================================================

Reachability is computed step by step as a 16-bit set of microcode indices.
The set of step 0 holds ``start_index`` of every valid port entry. A
transition entry of step ``s`` adds its ``next_index`` to the set of step
``s + 1`` when it is valid, its action is CONTINUE and its type part can match
the type of a valid word in the set of step ``s``, that is ``((type ^
value[39:32]) & mask[39:32]) == 0``. The select part of the entry is not
considered, so the set can hold indices that no packet reaches. A CONTINUE at
step 11 leads to DEPTH and adds nothing. Operand selectors have no illegal
codes. Key bytes and region bytes are numbered from 0, so a copy that ends at
region byte 63 and a write that ends at key byte 63 pass.

The first failure is reported as the failing rule, step and index of the
entry met first in image order, and the lowest rule number within the entry.
A REACH failure is reported at the word. A word with an uncorrectable error
fails ECC alone, ahead of every other rule of that word, counts as not valid
for reachability, and its stored data bits enter the CRC.

8.3 Commit Procedure
--------------------

Software replaces the tables as follows.

1. Wait until ``o_commit_done`` is high (STATUS.DONE), so the shadow bank is
   no longer in use.
2. Write the changed entries of the shadow bank. After reset, write every
   entry of it.
3. Start a check (CHECK_CTRL.START) and wait for CHECK_STATUS.DONE, which is
   set after CHECK_CYCLES (600) cycles. Compare CHECK_CRC and PASS with the
   CRC and rules computed from the software image.
4. Write the software CRC to COMMIT_CRC and arm COMMIT in COMMIT_CTRL.ACTION.
5. Issue the strobe, either a write of COMMIT_CTRL.STROBE or the chip-wide
   ``i_commit``, and read COMMIT_STATUS. ACCEPTED set means that packets
   from COMMIT_SEQ on are parsed with the new image. REASON tells why a
   strobe was refused.
6. To return to the previous image, arm REVERT and strobe. This is accepted
   while the old image is still draining, and needs no rewrite.

Set PARSE_EN once, at any point. It has no effect on the banks.

8.4 Several Instances
---------------------

A chip can hold several instances of the block that must parse with one
table version. They share one ``i_commit``, which the chip drives high for
one cycle and which reaches every instance in the same cycle. Each instance
takes the action armed in it in that beat, by the rules of the Interface
Specification, section 5.6, and records the sequence number of its own first
start after the strobe's cycle in its COMMIT_SEQ. The chip combines the
``o_commit_done`` outputs by AND, so the combined level is high when every
shadow bank can be written again.

Software replaces the tables of all instances as follows.

1. Wait until the AND of ``o_commit_done`` is high.
2. On every instance, carry out steps 2 to 4 of section 8.3.
3. Drive ``i_commit`` for one cycle, then read COMMIT_STATUS, EPOCH and
   COMMIT_SEQ of every instance. An instance that accepted parses its packets
   from COMMIT_SEQ on with the new image. An instance that refused keeps its
   epoch and its image, and REASON tells why.
4. When every instance accepted, the replacement is complete. Otherwise the
   instances parse two versions, and one of the following recoveries brings
   them back to one.

* Revert: arm REVERT on every instance that accepted and nothing on those
  that refused, and drive ``i_commit``. REVERT is accepted while the old
  image still drains. Every instance parses the previous version again.
* Recommit: remove the cause on every instance that refused, and arm nothing
  on the others. NOT_ARMED needs COMMIT armed, CRC_MISMATCH the right CRC in
  COMMIT_CRC, and CHECK_FAILED a corrected image that is checked again before
  COMMIT is armed. Then drive ``i_commit``. Every instance parses the new
  version.

In either recovery the instances that were not armed refuse the strobe with
NOT_ARMED, keep their epoch and set COMMIT_REFUSED, which software clears.
