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
``o_pslverr`` are low as well, unless an APB setup phase was presented in the
previous cycle (section 7). The APB requester should keep ``i_psel`` low while
``i_rst_n`` is low. Reset clears the sequence counter, the epoch, all FIFOs,
the in-flight counts, the registers of section 5 and the committed state of
both banks. Table contents are not reset and must be rewritten before parsing
is enabled.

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
Window FIFO full             The window is dropped.                               WIN_DROP
===========================  ===================================================  ==========

A dropped packet keeps its sequence number. One plus the gap of the dropped
entry is added to the gap of the next entry kept, saturating at 65535, so the
loss is seen in the next result (section 4.2).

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
exc.type     8             Header type of that step's microcode word, 0 where none was read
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
read-write and write-one-to-clear registers. A write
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
0x004    VERSION          RO      0x00010000  Major version [31:16], minor version [15:0]
0x008    CTRL             RW      0x00000000  Control (section 5.3)
0x00C    STATUS           RO      0x00000002  Status (section 5.3)
0x010    IRQ_STATUS       W1C     0x00000000  Sticky event bits (section 5.5)
0x014    IRQ_ENABLE       RW      0x00000000  Interrupt enables, same layout as IRQ_STATUS
0x018    EPOCH            RO      0x00000000  Epoch [7:0], active bank [8]
0x01C    INFLIGHT         RO      0x00000000  Packets in flight, bank 0 [8:0], bank 1 [24:16]
0x020    COMMIT_STATUS    RO      0x00000000  Last strobe (section 5.6)
0x024    COMMIT_SEQ       RO      0x00000000  First sequence number of the current epoch
0x040    DATA0 to DATA11  RW      0x00000000  Table staging data, DATA\ *n* at 0x040 + 4n
0x070    CMD              RW      0x00000000  Table command (section 5.4)
0x080    CNT_STARTS       RO      0x00000000  Packet starts numbered
0x084    CNT_WIN_DROP     RO      0x00000000  Windows dropped at a full window FIFO
0x088    CNT_START_DROP   RO      0x00000000  Packets dropped as fifth starts or surplus windows
0x08C    CNT_RES_DROP     RO      0x00000000  Results dropped at a full result FIFO
0x090    CNT_RX_BREAK     RO      0x00000000  Starts inside an open packet and window time-outs
0x094    CNT_ORPHAN       RO      0x00000000  Orphan segments
=======  ===============  ======  ==========  =====================================================

Counters are 32 bits, wrap, and are cleared only by reset.

INFLIGHT holds, for each bank, the packets that are still in the header steps
and can still read the tables. A packet is counted from a few cycles after its
start beat, within the 8 cycles of the rule in section 5.4, until it leaves
the last step, whatever its exception (NO_PROGRAM and RX_ERROR included).
Results waiting in the result FIFO or on the output are no longer counted, so
a CMD write can be accepted while ready is low. A packet dropped before it
leaves the steps (section 3.4) leaves the count when it is dropped.

5.3 Control and Status
----------------------

The CTRL and STATUS fields are listed in the following table.

=========  =====  ========  ============================================================
Register   Bits   Name      Meaning
=========  =====  ========  ============================================================
CTRL       0      PARSE_EN  Parse packets. Setting it makes bank 0 the committed table.
CTRL       31:1   -         Reserved, write zero, read zero
STATUS     0      PARSE_EN  Parsing enabled
STATUS     1      DONE      Level of ``o_commit_done``
STATUS     2      BUSY      Table access in progress
STATUS     31:3   -         Zero
=========  =====  ========  ============================================================

A change of PARSE_EN applies to packets whose start beat follows the cycle in
which the write completes. Packets already stamped keep their stamp and are
parsed with the table they were stamped for. In this release the epoch stays 0
and bank 0 is the only bank parsed.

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

A CMD write is rejected with ``o_pslverr`` high, sets TBL_ERR and accesses
nothing when any of the following holds in its setup phase cycle:

* PARSE_EN is set, or was set in any of the last 8 cycles;
* a packet of either bank is in flight (INFLIGHT not zero);
* TABLE is 3, STEP is above 11 for the microcode or transition table, or INDEX
  is out of range for the table.

A rejected CMD write leaves CMD unchanged. A read of CMD returns the last
accepted value with bits 31:13 zero. A CMD write with some byte strobes low
issues the command formed by merging the written bytes into the old CMD
value.

The 8-cycle rule covers the starts that are still being decoded when parsing
is disabled. Such starts are counted in INFLIGHT a few cycles after their
beat, and a start in the cycle in which PARSE_EN is cleared is stamped as
parsed. Reset clears the PARSE_EN history with the rest of the control state,
so after reset only the cycles from the first cycle with ``i_rst_n`` high
count towards the rule, and a CMD write whose setup phase is in that cycle is
not rejected for a PARSE_EN set before reset.

5.5 Interrupts
--------------

IRQ_STATUS holds sticky event bits, listed in the following table. Writing 1
clears a bit. An event in the cycle of a clearing write leaves the bit set.
``o_irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE.

=====  ==============  ===========================================================
Bit    Name            Set by
=====  ==============  ===========================================================
0      TBL_ERR         A rejected CMD write
1      ADDR_ERR        An access to an unmapped address
2      WIN_DROP        A window dropped at a full window FIFO
3      RES_DROP        A result dropped at a full result FIFO
4      RX_BREAK        A fifth start, a surplus window, a start inside an open
                       packet or a window time-out
5      ORPHAN          An orphan segment
6      COMMIT_REFUSED  A refused commit strobe
31:7   -               Reserved, read zero
=====  ==============  ===========================================================

5.6 Commit
----------

In this release no action can be armed. Every ``i_commit`` strobe is refused:
COMMIT_STATUS records it, COMMIT_REFUSED is set, and nothing else changes.
``o_commit_done`` stays high from the second cycle after reset. The COMMIT_STATUS fields are listed
in the following table.

=====  ========  ====================================================
Bits   Name      Meaning
=====  ========  ====================================================
0      SEEN      A strobe has been received since reset
1      ACCEPTED  The last strobe was accepted
7:4    REASON    Reason the last strobe was refused, 1 for not armed
31:8   -         Zero
=====  ========  ====================================================

5.7 Counters
------------

Each counter increments by the number of its events in a cycle. CNT_STARTS
counts every start that receives a sequence number, including dropped ones.
CNT_RX_BREAK counts starts inside an open packet and window time-outs, and
CNT_START_DROP counts fifth starts and surplus windows.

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
``i_commit`` in the first access cycle of a CMD write    The strobe is evaluated first
CTRL write and a packet start in the same cycle          The packet gets the old PARSE_EN
Two results and room for one in the result FIFO          The older is written, the younger dropped
Window completions beyond four in one beat               The youngest are dropped
Result pair taken in the first reset cycle               Transferred
APB transfer completing in the first reset cycle         A read returns the data shown, a write has
                                                         no effect
APB access in the first cycle after reset                Completes normally
APB setup phase in the last reset cycle                  The access phase completes normally after
                                                         reset, except that a CMD write is rejected
APB setup phase in a reset cycle followed by another     The access phase completes with no wait
reset cycle                                              state and no effect, and a CMD write is
                                                         rejected
Accepted strobe and a table write to the old bank        The write is rejected, because the old bank
(second release)                                         stays in use until every start of the
                                                         strobe's beat has been stamped and counted
=======================================================  ===========================================
