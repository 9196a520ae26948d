=====================================
Newlyn-PRS Interface Specification
=====================================

1. Overview
===========

Newlyn-PRS taps the 2048-bit segmented receive bus of one 400 Gb/s port
group, parses the first 128 bytes of every packet and returns one result per
packet, in arrival order, on a two-lane valid/ready stream. Tables are loaded
through a 32-bit APB4 port. The block has one clock and one reset, which also
serve the APB port. This document gives everything seen at the ports and
registers. The microcode word, the transition and port entries and the parse
rules are given in the Programming Reference.

2. Ports
========

2.1 Port List
-------------

The top-level module is ``nwl_top``. Its ports are listed in the following
table. Array ports are packed, with index 0 first on the wire and in the
least significant position.

==================  =====  ==========================  ==========================================
Port                Dir    Width                       Description
==================  =====  ==========================  ==========================================
i_clk               in     1                           Clock, 320 MHz
i_rst_n             in     1                           Synchronous reset, active low
i_seg_valid         in     [7:0]                       Segment carries data
i_seg_start         in     [7:0]                       First segment of a packet
i_seg_end           in     [7:0]                       Last segment of a packet
i_seg_empty         in     [7:0][4:0]                  Unused bytes at the end of an end segment
i_seg_error         in     [7:0]                       MAC error for the segment
i_seg_port          in     [7:0][2:0]                  Port of the segment
i_seg_data          in     [7:0][255:0]                Segment data, byte 0 in bits [7:0]
o_res_valid         out    [1:0]                       Result lane valid
i_res_ready         in     1                           Result stream ready
o_res               out    [1:0] nwl_result_t          Result lanes (section 4)
i_psel              in     1                           APB select
i_penable           in     1                           APB enable
i_pwrite            in     1                           APB write
i_paddr             in     [11:0]                      APB byte address
i_pwdata            in     [31:0]                      APB write data
i_pstrb             in     [3:0]                       APB write strobes
i_pprot             in     [2:0]                       APB protection, ignored
o_pready            out    1                           APB ready
o_prdata            out    [31:0]                      APB read data
o_pslverr           out    1                           APB error response
o_irq               out    1                           Interrupt, level, active high
i_commit            in     1                           Chip-wide commit strobe, one cycle
o_commit_done       out    1                           No drain in progress, level
==================  =====  ==========================  ==========================================

2.2 Reset
---------

Reset is synchronous. Every output port is driven straight from a flop, and
no output depends combinationally on an input port. The block is in reset from
the first clock edge that samples ``i_rst_n`` low, so the outputs change one
cycle after ``i_rst_n`` falls.

While ``i_rst_n`` is low the segment bus is ignored. From the second cycle
with ``i_rst_n`` low, ``o_res_valid``, ``o_irq`` and ``o_commit_done`` are
low. ``o_pready`` and
``o_pslverr`` are low as well, except in the access phase of a transfer whose
setup phase was in the previous cycle. A transfer set up in a reset cycle,
the last one included, completes with no wait state, ``o_pslverr`` high and
no effect, and the read data of such a read is not defined (section 7). The APB requester should keep ``i_psel`` low while
``i_rst_n`` is low. Reset clears the sequence counter, the epoch, all FIFOs,
the in-flight counts, the registers of section 5, an armed action, a check in
progress, the committed, checked and written state of both banks and the
valid bit of every transition entry in both banks. The rest of the tables is
kept, and a bank must be rewritten, checked and committed before packets are
parsed again.

In the first cycle with ``i_rst_n`` low the outputs still show the values
registered at the edge before. The outcome of that cycle is given in the
following table.

==============================  ================================================
Outputs                         Outcome in the first reset cycle
==============================  ================================================
``o_res_valid``, ``o_res``      The valid lanes are transferred if
                                ``i_res_ready`` is high. Results not taken, and
                                results still in the block, are discarded and
                                counted nowhere.
``o_pready``, ``o_prdata``,     An access phase with ``o_pready`` high completes.
``o_pslverr``                   A read returns the data shown. A write, a CMD
                                write included, has no effect, because reset
                                wins at that edge. A transfer that does not
                                complete in this cycle is abandoned, and the
                                requester must drop it and start it again after
                                reset.
``o_irq``, ``o_commit_done``    The values from before reset, low from the next
                                cycle.
==============================  ================================================

A CMD write that completed in the cycle before the first reset cycle has
written its microcode word or port start entry. A transition entry written
that way keeps its old contents, because reset wins at the edge that would
write it, and reset clears its valid bit.

In the first cycle with ``i_rst_n`` high the block accepts a segment bus beat
and an APB transfer. ``o_commit_done`` rises in the second cycle with
``i_rst_n`` high. Segments that continue a packet begun before reset ended are
orphans (section 3.4).

2.3 Port Timing
---------------

Every port is synchronous to the rising edge of ``i_clk``, whose period is
3125 ps, and the APB port shares this clock. Each input and output, the reset
included, is given the delay budget in the following table, as a share of the
period taken by the logic outside the block.

=====================  ========  =======  ===============================================
Constraint             Value     Share    Meaning
=====================  ========  =======  ===============================================
Input delay, maximum   1875 ps   60%      Latest change of an input after the clock edge
Input delay, minimum   312.5 ps  10%      Earliest change of an input after the clock edge
Output delay, maximum  1875 ps   60%      External path and setup of the receiving flop
Output delay, minimum  312.5 ps  10%      Shortest external path, set against its hold time
=====================  ========  =======  ===============================================

An input must therefore reach its first flop, and an output must leave its last
flop, within 1250 ps. The two maximum budgets add up to more than one period,
so no combinational path may run from an input port to an output port. The
budget is set in ``syn/nwl_top.sdc`` and timed by ``make synth``.

The port delays are counted from the clock at the flops outside the block,
which are taken to sit behind a clock tree with an insertion delay of 500 ps.
They refer to a virtual clock of the same period with a source latency of
500 ps. Before clock tree synthesis ``i_clk`` carries the same 500 ps as ideal
latency, so a path through a port sees exactly the budget of the table. After
clock tree synthesis the block's own tree replaces that latency, and a port
path gains or loses the difference between its tree and 500 ps.

3. Segment Bus
==============

3.1 Packets and Segments
------------------------

A beat is one cycle of the bus. Segment 0 is first on the wire. A packet
begins with a valid segment that has ``start`` set and ends with a valid
segment that has ``end`` set, which may be the same segment. Its data is the
sequence of valid segments from the start to the end, in segment order and
across beats. Invalid segments and beats may appear inside a packet and are
skipped. Each segment except the end segment carries 32 bytes. The end segment
carries 32 minus ``empty`` bytes. ``empty`` is ignored on other segments, and
``port`` is taken from the start segment only. Every field of a segment whose
``valid`` is low is ignored.

The traffic contract of a 400 Gb/s MAC is that packets are at least 64 bytes,
that at most 2n + 16 packets start in any n consecutive beats, and that a
packet window (section 3.2) completes within four beats after its start beat.
The first rule limits a beat to four starts. The block meets the latency and
loss figures of section 6 for traffic that keeps the contract. Traffic that
breaks it is handled as in section 3.4 and never hangs the block or loses a
packet silently.

3.2 Windows and Stamps
----------------------

The window of a packet is its first 128 bytes, taken from its first four valid
segments. Window byte ``i`` is packet byte ``i``. Bytes past the end of the
packet read as zero. Each window carries the stamps in the following table.

==========  ====  ==============================================================
Stamp       Bits  Value
==========  ====  ==============================================================
seq         32    Next value of the sequence counter, which starts at 0 after reset
                  and counts every start in segment order, wrapping
port        3     ``port`` of the start segment
epoch       8     Current table epoch at the start beat
len         8     Bytes of the window, 1 to 128
long        1     Set when the fourth segment of the window is not an end segment
rx_error    1     ``error`` was set on a segment of the window, or the window was cut
                  short by a contract break
prog_ok     1     Parsing was enabled and a table committed at the start beat
==========  ====  ==============================================================

A window completes in the beat that brings its fourth segment or its end
segment. A window that starts in segments 0 to 4, or that ends early,
completes in its start beat.

3.3 Dispatch
------------

Completed windows are queued in a 32-entry window FIFO, oldest first, and
issued at up to two per cycle, alternating between the two engines. The port
start entry of the packet's port, read from the bank of the packet's epoch,
gives the first microcode index and the first header offset. A packet whose
``prog_ok`` stamp is clear, or whose port entry is not valid, is not parsed and
gets the exception NO_PROGRAM. A packet with ``rx_error`` set gets RX_ERROR,
which takes priority. Both record step 15, type 0 and offset 0, and the result
has an end offset of 0.

3.4 Contract Breaks
-------------------

Every break of the traffic contract has the fixed outcome given in the
following table. Each is counted (section 5.7) and sets an interrupt status bit
(section 5.5).

===========================  ===================================================  ==========
Break                        Outcome                                              Status bit
===========================  ===================================================  ==========
Fifth or later start in a    The packet is numbered and dropped. Its segments     RX_BREAK
beat                         still belong to it.
More than four windows       The youngest surplus windows are dropped, as for a   RX_BREAK
complete in one beat         fifth start. A window pending from the previous
                             beat counts against the four.
Start while a packet is      The open packet ends at the segment before the       RX_BREAK
open                         start. If its window was incomplete, the window
                             completes as received with ``rx_error``.
Window incomplete at the     The window completes as received with ``rx_error``.  RX_BREAK
end of the fourth beat       Later segments of the packet are accepted and
after its start beat         ignored.
Valid segment that is not a  The segment is ignored.                              ORPHAN
start, outside any packet
Window FIFO full             The window is dropped. When windows complete in one  WIN_DROP
                             beat and the FIFO has room for some of them, the
                             older are written and the younger dropped.
===========================  ===================================================  ==========

A dropped packet keeps its sequence number. One plus the gap of the dropped
entry is added to the gap of the next entry kept, saturating at 65535, so the
loss is seen in the next result (section 4.2).

A packet dropped as a fifth start or as a surplus window has no window
time-out. A packet whose window timed out stays open, so a start inside it is
counted as a second break.

4. Result Stream
================

4.1 Handshake
-------------

The block presents up to two results per cycle. Lane 0 always holds the older
result, and ``o_res_valid[1]`` is never set without ``o_res_valid[0]``. A
transfer takes every valid lane in a cycle where ``i_res_ready`` is high. While
``i_res_ready`` is low the valid lanes and their data are held. Results leave in
sequence order. With ``i_res_ready`` held high no result is lost.

``i_res_ready`` drives only the enables of the output register and of a
two-result skid register behind it, so it can arrive late in the cycle.
Results that leave the result FIFO while the output is held wait in the skid
register and are presented next after the held pair. In the first cycle in
which ``i_res_ready`` is high again the held lanes are transferred, one or
two. From the next cycle the stream runs at two results per cycle for as long
as two or more results wait in the block. The skid register is empty while ``i_res_ready`` stays high, so
it adds no latency.

4.2 Result Record
-----------------

The result record ``nwl_result_t`` contains the fields in the following table,
from the most significant end.

===========  ============  ====================================================================
Field        Bits          Meaning
===========  ============  ====================================================================
seq          32            Sequence number of the packet
port         3             Port of the start segment
epoch        8             Table epoch the packet was parsed with
key          512           Lookup key, key byte ``i`` in bits [8i+7:8i], unwritten bytes zero
map          12 x 16       Header map, entry ``i`` in bits [16i+15:16i] as {type[7:0], offset[7:0]}
map_count    4             Valid map entries, 0 to 12. Entries from map_count up are zero.
end_offset   16            Byte offset just past the last parsed header
exc.kind     4             Exception kind, 0 for none (Programming Reference, section 5)
exc.step     4             Step 0 to 11 where the exception was raised, 15 before the first step
exc.type     8             Header type of that step's microcode word, 0 where none was read or the word is invalid or uncorrectable
exc.offset   8             Header offset of that step, saturated at 255
gap          16            Packets lost immediately before this result, saturating at 65535
===========  ============  ====================================================================

When exc.kind is 0 the other exception fields are 0.

For consecutive results A and B, B.seq = A.seq + 1 + B.gap modulo 2^32 unless
B.gap is 65535, in which case B.seq is at least A.seq + 65536.

4.3 Result FIFO
---------------

Results wait in a 64-entry result FIFO, ahead of the skid and output
registers, which hold two results each. When the FIFO has no room for a result, the
result is dropped, the RES_DROP status bit is set, the result drop counter
increments, and one plus the dropped result's gap is added to the gap of the
next result written. When two results arrive and there is room for one, the
older is kept.

5. Registers
============

5.1 Access
----------

Registers are 32 bits wide at word-aligned byte addresses. ``i_paddr[1:0]``
and ``i_pprot`` are ignored. Writes honour ``i_pstrb`` byte by byte on
read-write and write-one-to-clear registers, and a CHECK_CTRL write with
``i_pstrb[0]`` low starts no check. A write
to a read-only register is ignored and completes without error. Every access
to an address not listed completes with ``o_pslverr`` high, changes nothing,
reads zero and sets ADDR_ERR. Register accesses complete with no wait state.
An accepted write to CMD holds ``o_pready`` low for 1 to 4 cycles while the
table is accessed. A rejected CMD write completes with no wait state.

The address is decoded in the setup phase, and ``o_pready``, ``o_prdata`` and
``o_pslverr`` are registered at the end of the setup phase cycle. A read
therefore returns the register as it stood in the setup phase cycle, and
events of that cycle are seen by the next read. A write takes effect at the
end of the first access cycle.
``STATUS.BUSY`` is set during the table access and therefore cannot be read
as 1 over APB in this release.

The software view is the C header ``sw/nwl_regs.h``.

5.2 Register Map
----------------

The registers are listed in the following table.

=======  ===============  ======  ==========  =====================================================
Offset   Name             Access  Reset       Description
=======  ===============  ======  ==========  =====================================================
0x000    ID               RO      0x4E574C50  Block identifier
0x004    VERSION          RO      0x00030000  Major version [31:16], minor version [15:0]
0x008    CTRL             RW      0x00000000  Control (section 5.3)
0x00C    STATUS           RO      0x00000000  Status (section 5.3)
0x010    IRQ_STATUS       W1C     0x00000000  Sticky event bits (section 5.5)
0x014    IRQ_ENABLE       RW      0x00000000  Interrupt enables, same layout as IRQ_STATUS
0x018    EPOCH            RO      0x00000000  Epoch [7:0], active bank [8]
0x01C    INFLIGHT         RO      0x00000000  Packets in flight, bank 0 [8:0], bank 1 [24:16]
0x020    COMMIT_STATUS    RO      0x00000000  Last strobe (section 5.6)
0x024    COMMIT_SEQ       RO      0x00000000  First sequence number of the current epoch
0x028    BANK_STATUS      RO      0x00000002  State of the two banks (section 5.6)
0x02C    COMMIT_CRC       RW      0x00000000  Expected CRC of the bank to commit (section 5.6)
0x030    COMMIT_CTRL      RW      0x00000000  Armed action and local strobe (section 5.6)
0x034    CHECK_CTRL       WO      0x00000000  Check start (section 5.8)
0x038    CHECK_STATUS     RO      0x00000000  Result of the last check (section 5.8)
0x03C    CHECK_CRC        RO      0x00000000  CRC computed by the last check (section 5.8)
0x040    DATA0 to DATA11  RW      0x00000000  Table staging data, DATA\ *n* at 0x040 + 4n
0x070    CMD              RW      0x00000000  Table command (section 5.4)
0x080    CNT_STARTS       RO      0x00000000  Packet starts numbered
0x084    CNT_WIN_DROP     RO      0x00000000  Windows dropped at a full window FIFO
0x088    CNT_START_DROP   RO      0x00000000  Packets dropped as fifth starts or surplus windows
0x08C    CNT_RES_DROP     RO      0x00000000  Results dropped at a full result FIFO
0x090    CNT_RX_BREAK     RO      0x00000000  Starts inside an open packet and window time-outs
0x094    CNT_ORPHAN       RO      0x00000000  Orphan segments
0x098    CNT_RESULTS      RO      0x00000000  Results delivered on the result stream
0x09C    CNT_ECC_CORR     RO      0x00000000  Traffic microcode reads with a corrected error
0x0A0    CNT_ECC_UNCORR   RO      0x00000000  Traffic microcode reads with an uncorrectable error
0x0A4    CNT_COMMIT       RO      0x00000000  COMMIT strobes accepted
0x0A8    CNT_REVERT       RO      0x00000000  REVERT strobes accepted
0x0AC    CNT_REFUSED      RO      0x00000000  Strobes refused
0x0B0    ECC_LOG          W1C     0x00000000  First microcode read error since cleared (section 5.9)
0x0C0    CNT_KIND0 to     RO      0x00000000  Results delivered with exception kind *k*, CNT_KIND\ *k*
         CNT_KIND10                           at 0x0C0 + 4k, kind 0 for no exception
=======  ===============  ======  ==========  =====================================================

Counters are 32 bits, wrap, and are cleared only by reset. CHECK_CTRL reads
zero.

INFLIGHT holds, for each bank, the packets that are still in the header steps
and can still read the tables. A packet is counted in the bank of its epoch
from a few cycles after its start beat, within STAMP_LAG (8) cycles, until it
leaves the last step, whatever its exception (NO_PROGRAM and RX_ERROR
included). Results waiting in the result FIFO or on the output are no longer
counted, so a drain ends while ready is low. A packet dropped before it
leaves the steps (section 3.4) leaves the count when it is dropped.

5.3 Control and Status
----------------------

The CTRL and STATUS fields are listed in the following table.

=========  =====  ===========  ============================================================
Register   Bits   Name         Meaning
=========  =====  ===========  ============================================================
CTRL       0      PARSE_EN     Parse packets
CTRL       31:1   -            Reserved, write zero, read zero
STATUS     0      PARSE_EN     Parsing enabled
STATUS     1      DONE         Level of ``o_commit_done``, which rises in the second
                               cycle after reset
STATUS     2      BUSY         Table access in progress
STATUS     3      CHECK_BUSY   Check in progress, the same as CHECK_STATUS.BUSY
STATUS     31:4   -            Zero
=========  =====  ===========  ============================================================

PARSE_EN is a global enable and commits no table. A packet is parsed when
PARSE_EN is set and the active bank holds a committed image at its start beat
(its ``prog_ok`` stamp). A change of PARSE_EN applies to packets whose start
beat follows the cycle in which the write completes. Packets already stamped
keep their stamp and are parsed with the bank of their epoch.

5.4 Table Access
----------------

Tables are reached through the staging registers DATA0 to DATA11 and the
command register CMD, whose fields are listed in the following table.

=======  =======  ====================================================
Bits     Name     Meaning
=======  =======  ====================================================
1:0      TABLE    0 microcode, 1 transition, 2 port start, 3 illegal
2        BANK     Bank accessed
3        WRITE    1 writes the entry from DATA, 0 reads it into DATA
7:4      STEP     Step 0 to 11, ignored for the port start table
12:8     INDEX    Microcode 0 to 15, transition 0 to 31, port 0 to 7
31:13    -        Reserved, ignored, read zero
=======  =======  ====================================================

An entry is held in the staging registers least significant bit first, entry
bit ``b`` in DATA\ *b/32* bit ``b mod 32``. A write uses only the entry's bits.
A read sets the entry's bits in DATA and clears the unused bits of the
registers it covers. A microcode write writes both engine copies of the word.
A read returns the engine 0 copy.

Software writes and reads only the shadow bank, which is the bank that is not
active (bank 1 after reset). A CMD write, for a table write or a table read
alike, is rejected with ``o_pslverr`` high, sets TBL_ERR and accesses nothing
when any of the following holds in its setup phase cycle, after a strobe of
the same cycle has been evaluated (section 7):

* BANK is the active bank;
* BANK is in use, because packets stamped for it are still in flight or it
  was active within the last STAMP_LAG (8) cycles (BANK_STATUS.IN_USE);
* a check is in progress (STATUS.CHECK_BUSY);
* TABLE is 3, STEP is above 11 for the microcode or transition table, or INDEX
  is out of range for the table.

A microcode read decodes the word (Programming Reference, section 3.1). When
no chunk has an uncorrectable error, DATA receives the corrected word. When a
chunk has an uncorrectable error, DATA receives the stored data bits of all
six chunks without correction, and the CMD write completes with
``o_pslverr`` high after its wait states, without setting TBL_ERR. Either
error sets its interrupt status bit and is offered to the error log (section
5.9) as a table read. A microcode write stores the word with its check bits,
so a word read back after a write has no error.

A rejected CMD write leaves CMD unchanged. A read of CMD returns the last
accepted value with bits 31:13 zero. A CMD write with some byte strobes low
issues the command formed by merging the written bytes into the old CMD
value.

An accepted table write marks its bank as written when it is accepted, before
the entry reaches the table. This clears the bank's CHECKED and COMMITTED bits
in BANK_STATUS. An accepted table read changes no bank state.

While ``o_commit_done`` is high the shadow bank is not in use, so a CMD write
to it whose setup phase is in such a cycle is not rejected for the bank, and
neither is a check start. After reset the shadow bank is not in use from the
first cycle with ``i_rst_n`` high, one cycle before ``o_commit_done`` rises.
Reset clears the valid bit of every transition entry and keeps the rest of
the tables. After reset every entry of a bank must be written before the bank
is checked, because the check reads every entry (section 5.8).

5.5 Interrupts
--------------

IRQ_STATUS holds sticky event bits, listed in the following table. Writing 1
clears a bit. An event in the cycle of a clearing write leaves the bit set.
``o_irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE.

=====  ==============  ===========================================================
Bit    Name            Set by
=====  ==============  ===========================================================
0      TBL_ERR         A rejected CMD write or a refused check start, at the end
                       of the transfer's first access cycle, so ``o_irq`` can
                       rise in the next cycle
1      ADDR_ERR        An access to an unmapped address
2      WIN_DROP        A window dropped at a full window FIFO
3      RES_DROP        A result dropped at a full result FIFO
4      RX_BREAK        A fifth start, a surplus window, a start inside an open
                       packet or a window time-out
5      ORPHAN          An orphan segment
6      COMMIT_REFUSED  A refused strobe
7      DRAIN_DONE      The end of a drain, in the cycle before ``o_commit_done``
                       rises after an accepted strobe
8      CHECK_DONE      The end of a check
9      ECC_CORR        A microcode read with a corrected error and no uncorrectable
                       one, by traffic, a CMD read or a check
10     ECC_UNCORR      A microcode read with an uncorrectable error, by traffic, a
                       CMD read or a check
31:11  -               Reserved, read zero
=====  ==============  ===========================================================

5.6 Commit, Revert and Drain
----------------------------

The epoch is an 8-bit counter that starts at 0 after reset, and its least
significant bit names the active bank. Every packet is stamped at its start
beat with the current epoch. Every table read made for the packet (port start
entry, microcode word and transition entries) uses the bank of that epoch, so
a packet is parsed by exactly one table version.

After reset no bank holds a committed image, the epoch is 0, bank 0 is active
and every packet gets NO_PROGRAM. Software writes the shadow bank, checks it
(section 5.8), arms COMMIT with the CRC it computed for the image and issues a
strobe. The strobe is ``i_commit`` or a write of 1 to COMMIT_CTRL.STROBE, whose
strobe cycle is the write's first access cycle. ``i_commit`` and the local
strobe in one cycle count as one strobe. Every strobe, accepted or refused,
clears the armed action.

The COMMIT_CTRL fields are listed in the following table.

=====  ========  ============================================================
Bits   Name      Meaning
=====  ========  ============================================================
1:0    ACTION    Armed action: 0 none, 1 COMMIT, 2 REVERT, 3 none. Reads the
                 value written, 3 included, until a strobe clears it to 0.
8      STROBE    Writing 1 issues a local strobe. Reads 0. A write that sets
                 STROBE leaves ACTION as it was and ignores the ACTION bits.
31:9   -         Reserved, read zero
=====  ========  ============================================================

A strobe with COMMIT armed is accepted when the shadow bank is not in use, a
check of it has passed since its last write, and COMMIT_CRC equals the CRC of
that check. A strobe with REVERT armed is accepted when the shadow bank holds
a committed image that has not been written since (BANK_STATUS.COMMITTED), so
it may still be draining. Either action is refused while a check is in
progress or a CMD write has been accepted and not yet completed. For a strobe,
both count from the first access cycle of the write that started them, one
cycle before STATUS.BUSY or CHECK_STATUS.BUSY reads 1, to the last cycle in
which that bit is set. A refused
strobe sets COMMIT_REFUSED, records its reason and changes nothing else. The
reasons are checked in the order of the following table, and the first that
applies is recorded.

======  ================  ===========================================================
Reason  Name              Strobe refused because
======  ================  ===========================================================
1       NOT_ARMED         No action is armed (ACTION 0 or 3)
6       ACCESS_BUSY       A check or an accepted CMD write is in progress
5       BANK_IN_USE       COMMIT only: the shadow bank is still in use (draining)
2       NOT_CHECKED       COMMIT only: no check of the shadow bank has completed since
                          its last write or since reset
3       CHECK_FAILED      COMMIT only: that check found a failing rule
4       CRC_MISMATCH      COMMIT only: COMMIT_CRC differs from that check's CRC
7       NO_REVERT         REVERT only: the shadow bank holds no committed image, or
                          it was written after it was committed
======  ================  ===========================================================

An accepted strobe increments the epoch in the strobe's cycle. Packets whose
start segment is on the bus in that cycle, up to four, keep the old epoch,
and packets starting from the next beat take the new one, so the shadow bank
becomes active and the old active bank becomes the shadow bank. COMMIT marks
the newly active bank as committed. The old bank keeps its committed image,
which a later REVERT can make active again without rewriting it. COMMIT_SEQ
takes the sequence number of the first start after the strobe's cycle. It is
loaded from the receive sequence counter once the strobe's beat has been
numbered, so a read returns the new value when its setup phase is in the third
cycle after the strobe's cycle or later.

A bank is in use while it is active, while its INFLIGHT count is not zero, and
for STAMP_LAG (8) cycles after it stops being active, so every start of the
strobe's beat is stamped and counted before the old bank can be released.
Draining is the time in which the shadow bank is in use. ``o_commit_done`` is
high while the shadow bank is not in use. It falls in the cycle after an
accepted strobe and rises when the drain ends, and DRAIN_DONE is set then.
During a drain a COMMIT is refused and a REVERT is accepted. Results waiting
in the result FIFO or on the output never hold a drain.

The COMMIT_STATUS and BANK_STATUS fields are listed in the following table.

==============  =====  ============  =========================================================
Register        Bits   Name          Meaning
==============  =====  ============  =========================================================
COMMIT_STATUS   0      SEEN          A strobe has been received since reset
COMMIT_STATUS   1      ACCEPTED      The last strobe was accepted
COMMIT_STATUS   3:2    ACTION        Action armed at the last strobe, 0 when ACTION
                                     was 0 or 3
COMMIT_STATUS   7:4    REASON        Reason the last strobe was refused, 0 when accepted
COMMIT_STATUS   31:8   -             Zero
BANK_STATUS     0      ACTIVE        Active bank, EPOCH bit 0
BANK_STATUS     2:1    IN_USE        Bank ``b`` is in use, in bit 1 + b
BANK_STATUS     4:3    COMMITTED     Bank ``b`` holds a committed image not written since,
                                     in bit 3 + b
BANK_STATUS     6:5    CHECKED       Bank ``b`` passed a check since its last write, in
                                     bit 5 + b
BANK_STATUS     31:7   -             Zero
==============  =====  ============  =========================================================

5.7 Counters
------------

Each counter increments by the number of its events in a cycle. An event is
counted within four cycles, so a read whose setup phase is four or more
cycles after the event's cycle returns a count that includes it. For
CNT_STARTS, CNT_START_DROP, CNT_RX_BREAK and CNT_ORPHAN the event's cycle is
the cycle after the beat in which the event happens on the bus. The events
are listed in the following table.

==============  ===============================================================
Counter         Event
==============  ===============================================================
CNT_STARTS      A start that receives a sequence number, dropped ones included
CNT_WIN_DROP    A window dropped at a full window FIFO
CNT_START_DROP  A fifth or later start in a beat, or a surplus window
CNT_RES_DROP    A result dropped at a full result FIFO
CNT_RX_BREAK    A start inside an open packet, or a window time-out
CNT_ORPHAN      An orphan segment
CNT_RESULTS     A result transferred on the result stream (a valid lane in a
                cycle with ``i_res_ready`` high)
CNT_KIND\ *k*   A result transferred on the result stream whose exc.kind is *k*
CNT_ECC_CORR    A microcode read made for a packet at a step, with a corrected
                error in some chunk and no uncorrectable error
CNT_ECC_UNCORR  A microcode read made for a packet at a step, with an
                uncorrectable error in some chunk
CNT_COMMIT      An accepted strobe with COMMIT armed
CNT_REVERT      An accepted strobe with REVERT armed
CNT_REFUSED     A refused strobe, whatever its reason
==============  ===============================================================

A result is counted in CNT_RESULTS and in the CNT_KIND counter of its kind
only when it leaves on the result stream. A result dropped at a full result
FIFO is counted in CNT_RES_DROP alone, and a result discarded by reset is not
counted. A result transferred in the first reset cycle (section 2.2) is not
counted either, because reset clears the counters at the edge that ends that
cycle. The eleven CNT_KIND counters therefore add up to CNT_RESULTS. A packet
reads one microcode word at each step it enters as ACTIVE, so a packet raising
ECC at a step counts once in CNT_ECC_UNCORR. CMD reads and check reads are not
counted, and set only the interrupt bits and the error log.

5.8 Check
---------

A write of 1 to CHECK_CTRL bit 0 (START) starts a check of the shadow bank.
The start is decided in the write's setup phase cycle, after a strobe of that
cycle. It is refused with ``o_pslverr`` high and TBL_ERR set when the shadow
bank is in use or a check is already in progress, and then changes nothing.
A write with bit 0 clear has no effect.

The check reads every entry of the shadow bank in the image order of the
Programming Reference, section 8.1, computes the CRC-32 of the image and
applies the consistency rules of section 8.2 of that document. It reads the
tables through the request path of CMD, so CMD writes are rejected while it
runs. It never reads a bank that is active or in use, and it never stalls
traffic. Its time is fixed: CHECK_STATUS.BUSY is set from the cycle after the
first access cycle of the start write, and exactly CHECK_CYCLES (600) cycles
after that first access cycle BUSY is clear, DONE is set, CHECK_DONE is set
and the result registers hold the result. A check started after reset or
after a write of the bank finds the same result every time for the same
image.

The CHECK_STATUS fields are listed in the following table. CHECK_CRC holds
the CRC of the last completed check. While a check runs, PASS, BANK, RULE,
STEP, INDEX and CHECK_CRC keep the values of the last completed check.

=====  =======  ==================================================================
Bits   Name     Meaning
=====  =======  ==================================================================
0      BUSY     Check in progress
1      DONE     A check has completed since reset. Cleared when a check starts.
2      PASS     The last completed check found no failing rule
3      BANK     Bank of the last completed check
7:4    RULE     First failing rule (Programming Reference, section 8.2), 0 if none
11:8   STEP     Step of the first failure
16:12  INDEX    Microcode word or transition entry index of the first failure
31:17  -        Zero
=====  =======  ==================================================================

The check decodes every microcode word it reads. It takes the CRC over the
corrected data bits, or over the stored data bits of a word with an
uncorrectable error. Such a word fails rule 8 (ECC) and no other rule is
applied to it. The check's reads set the ECC interrupt status bits and are
offered to the error log as table reads.

The first failure is the one met first in image order, and within one entry
the rule with the lowest number, except that ECC is the only rule reported
for a word with an uncorrectable error. RULE, STEP and INDEX are zero when PASS is
set. A table write to the checked bank after the check clears its
BANK_STATUS.CHECKED bit but leaves CHECK_STATUS and CHECK_CRC unchanged.

5.9 Microcode Errors
--------------------

Every microcode word is stored with six 8-bit SECDED codes (Programming
Reference, section 3.1). Every read decodes the word. A single-bit error in a
chunk, in a data bit or a code bit, is corrected, and the packet is parsed as
with the clean word. A double-bit error in any chunk of the word makes the
read uncorrectable. A packet whose read at a step is uncorrectable raises ECC
at that step (Programming Reference, section 5), and nothing of the word is
used. Corrected data is never written back.

ECC_LOG holds the first error since reset or since it was last cleared, in
the fields of the following table. Writing 1 to bit 0 clears the whole
register. An error in the cycle of a clearing write is recorded, so the
register then holds that error. When several errors occur in one cycle, the
one recorded is the first in the order: traffic reads by step, engine 0
before engine 1, then the table read.

=====  =============  ============================================================
Bits   Name           Meaning
=====  =============  ============================================================
0      VALID          An error is recorded
1      UNCORR         1 when the read was uncorrectable, 0 when it was corrected
2      TABLE          1 for a CMD or check read, 0 for a traffic read
3      ENGINE         Engine of a traffic read, 0 for a table read
4      BANK           Bank read
7:5    -              Zero
11:8   STEP           Step of the word
15:12  INDEX          Index of the word
18:16  CHUNK          Lowest chunk with an uncorrectable error, else the lowest
                      corrected chunk
31:19  -              Zero
=====  =============  ============================================================

Each engine has its own copy of each bank's words, written together by a
CMD write. A CMD or check read returns engine 0's copy. An error in engine
1's copy is seen only by the packets of engine 1.

For error injection in simulation, the RAM wrapper of each copy has a test
backdoor that flips stored bit ``b`` (0 to 431, in the stored layout of the
Programming Reference, section 3.1) of one word. A flip made between two
clock edges is seen by every read of that word whose address is latched at
the later edge or after it, until the word is written again, and by no read
latched at an earlier edge.

The read of a packet at step ``k`` (0 to 11) latches its address at a clock
edge. With ``i_res_ready`` held high, the packet's result is first valid on
``o_res`` after the edge that comes 99 - 8k edges later, so 99 edges after the
read of step 0 and 11 edges after the read of step 11. This holds only for a
packet that reads at step ``k``, that is, one still ACTIVE when it enters that
step.

6. Performance
==============

The fixed figures of the block are listed in the following table.

======================================  ==========================================
Figure                                  Value
======================================  ==========================================
Packets accepted by the engines         2 per cycle
Start-of-packet to result latency       at most 120 cycles with ``i_res_ready`` high
Result loss with ``i_res_ready`` high   none, for traffic that keeps the contract
Window FIFO                             32 entries
Result FIFO                             64 entries
======================================  ==========================================

Latency is counted from the beat that carries the start segment to the first
cycle in which the result is valid on ``o_res``.

7. Ordering and Races
=====================

Where requests meet on one resource the outcome is fixed as in the following
table.

=======================================================  ===========================================
Case                                                     Outcome
=======================================================  ===========================================
Event and software clear of the same IRQ_STATUS bit      The bit stays set
in one cycle
CTRL write and a packet start in the same cycle          The packet gets the old PARSE_EN
Two results and room for one in the result FIFO          The older is written, the younger dropped
Windows completing in one beat and room for some of      The older are written, the younger dropped
them in the window FIFO
Window completions beyond four in one beat               The youngest are dropped
Result pair taken in the first reset cycle               Transferred
APB transfer completing in the first reset cycle         A read returns the data shown, a write has
                                                         no effect
APB access in the first cycle after reset                Completes normally
APB setup phase in the last reset cycle                  The access phase completes in the first
                                                         cycle after reset with no wait state,
                                                         ``o_pslverr`` high and no effect, for any
                                                         address and direction. A CMD write or a
                                                         check start sets TBL_ERR, and no other
                                                         transfer sets a status bit.
APB setup phase in a reset cycle followed by another     The access phase completes in reset with no
reset cycle                                              wait state, ``o_pslverr`` high and no
                                                         effect, for any address and direction
Strobe in the setup phase cycle of a CMD write           The strobe is evaluated first and the CMD
                                                         write is judged on the state after it. A
                                                         write to the bank the strobe makes active
                                                         is rejected.
Strobe in the setup phase cycle of a check start         The strobe is evaluated first. When it is
                                                         accepted the start is refused, because the
                                                         shadow bank is then in use.
Strobe in a later cycle of an accepted CMD write         The strobe is refused with ACCESS_BUSY
(access phase and wait states)
Strobe in the first access cycle of an accepted check    The strobe is refused with ACCESS_BUSY,
start, or later while the check runs                     because the check is in progress
Accepted strobe and a table write to the old bank        The write is rejected, because the old bank
in the same or a later cycle of the drain                stays in use until every start of the
                                                         strobe's beat has been stamped and counted
                                                         and its last packet has left the steps
``i_commit`` and a local strobe in one cycle             One strobe
Strobe and a COMMIT_CTRL write arming an action in       The strobe is evaluated with the action
the same cycle                                           armed before it and clears it, then the
                                                         write arms its action
Strobe and a COMMIT_CRC write in the same cycle          The strobe compares the value before the
                                                         write
Accepted strobe and packet starts in the same cycle      The packets keep the old epoch
Packet starts in the cycle after an accepted strobe      The packets take the new epoch
Strobe in the first cycle in which                       The check has completed, so a COMMIT is
CHECK_STATUS.DONE is set after a check                   judged on its result
CMD write whose setup phase is in the first cycle of     Accepted when it is otherwise legal
a high ``o_commit_done``
Reset during a drain or a check                          The drain and the check are abandoned. After
                                                         reset no bank is committed or checked and
                                                         a strobe in the first cycle after reset is
                                                         refused with NOT_ARMED
=======================================================  ===========================================

