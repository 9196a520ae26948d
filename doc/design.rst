=============================
Newlyn-PRS Design Description
=============================

1. Design
=========

Newlyn-PRS is a microcode-programmable header parser for one 400 Gb/s port
group. It taps the 2048-bit segmented receive bus, captures the first 128
bytes of every packet and parses them in one of two identical engines of
twelve header steps. Each step parses one header under the control of the
microcode word that the header's type selects, following the five-part stage
of "400G Programmable Packet Parsing on a Single FPGA" (section 4): type
lookup, locate, extract, compute and key build. All protocol knowledge lives
in tables. The block has one clock, ``i_clk`` at 320 MHz, and one synchronous
active-low reset. There is no clock domain crossing and no clock gate.

The packet path never stalls. Each engine accepts one packet per cycle, and
every packet spends exactly eight cycles in every step, whether it is being
parsed, is already done or carries an exception. The only backpressure point
is the result FIFO.

.. code-block:: text

   segment bus                                                      result stream
   8 x 256 bit  +--------+   +---------+   +---------------------+   +--------+  2 lanes
   ------------>| nwl_rx |-->| nwl_disp|-->| nwl_stage 0 .. 11   |-->| nwl_out|---------->
                | window |   | start   |   |  engine 0 (nwl_step)|   | merge  |
                | FIFO   |   | table   |   |  engine 1 (nwl_step)|   | FIFO   |
                +--------+   +---------+   |  nwl_ucode nwl_tcam |   +--------+
                     |            ^        +---------------------+       |
                     v            |                  ^                   v
                +------------------------------------------------------------+
   APB4 <------>| nwl_cfg: registers, table access, epochs, in-flight counts |--> o_irq
                +------------------------------------------------------------+

2. Units
========

The units are listed in the following table.

=============  =========  ======================================================
Unit           Instances  Function
=============  =========  ======================================================
nwl_rx         1          Segment decode, window capture, stamps, contract breaks
nwl_wfifo      1          Window FIFO, 32 entries in four banks
nwl_disp       1          Strict alternation into the engines, port start table
nwl_stage      12         One header step of both engines
nwl_ucode      12         Microcode of one step, two banks, one read port per engine
nwl_tcam       12         Transition table of one step, two banks, two match ports
nwl_step       24         Step datapath and control of one engine
nwl_loc        24         64-byte region select
nwl_ext        24         Eight field extractors
nwl_alu        24         Three operator pipelines and the result select
nwl_key        24         Key writes
nwl_out        1          In-order merge, result FIFO, gap count
nwl_cfg        1          APB registers, table access, epoch, in-flight counts
nwl_ram_sp     48         One-port RAM wrapper (microcode)
nwl_ram_tp     6          One-read one-write RAM wrapper (window and result FIFOs)
=============  =========  ======================================================

Types, record layouts and constants are in the package ``nwl_pkg``. RAMs sit
behind ``nwl_ram_sp`` and ``nwl_ram_tp``. A wrapper whose array holds more
than 4,096 bits tiles it in width and depth from ASAP7 macros, the one-port
fakeram7_64x28 for ``nwl_ram_sp`` and the one-read one-write
fakeregfile_32x46 for ``nwl_ram_tp``. Smaller arrays stay in flops. The same
tiling runs in simulation, where ``rtl/macro`` holds models of the two
macros, so every test exercises it. A microcode copy of 16 words uses 14
fakeram7_64x28 macros, a window FIFO bank 24 fakeregfile_32x46 and a result
FIFO bank 18.

The Liberty files of the two macros give the read data only as a timing arc
from the rising clock edge. The design therefore takes the read data as valid
only in the cycle after a read. It is undefined after a cycle without a read,
after a write to the one-port macro and for a read of the word written at the
same edge of the register file. The macro models, and the flop arrays in
simulation, return X in these cases, which Verilator turns into random
values, so a user that relies on them fails its tests. Every user takes the word in the cycle after
its read, or reads it again, as given in the following table.

==========  ======================================================================
User        Read data use
==========  ======================================================================
nwl_ucode   Registered by the step at cycle 2 and by the configuration read path
nwl_wfifo   Sent to dispatch in the cycle after the read, 64 places for 32 entries
nwl_out     Held entries are read again in every cycle they wait
==========  ======================================================================

3. Packet Path
==============

3.1 Receive
-----------

``nwl_rx`` registers the bus and decodes the beat. Every valid segment is
assigned to the open packet or to a start in the same beat, so idle segments
inside a packet are skipped. Starts are numbered in segment order and stamped
with the epoch and the parse enable. A window is assembled from the first four
valid segments of its packet. At most one window is pending across a beat
boundary, and at most four windows are written into the window FIFO per beat,
the pending window counting against the four. The window FIFO has 32 entries
in four banks selected by entry index modulo four, so four consecutive writes
and two consecutive reads fall on distinct banks. An entry read in a cycle
leaves room for a write in the same cycle. The banks provide 64 places, so
that write never goes to the place being read, and the extra rows fit in the
32-word register files. Every drop point adds one
plus the dropped entry's gap to the next kept entry and removes the packet
from its bank's in-flight count. The input register loads only the fields of
valid segments, and the capture register only the lanes that carry a window.

3.2 Dispatch
------------

``nwl_disp`` pops up to two windows per cycle and sends packet n to engine n
mod 2, counted from reset. It reads the port start table of the packet's bank
and builds the initial packet context.

3.3 Header Step
---------------

A step lasts eight cycles. The packet context moves through the step with the
packet, and the cycle plan is given in the following table.

=====  ===================================================================
Cycle  Work
=====  ===================================================================
1      Microcode read of the packet's index from the bank of its epoch
2      Word decode
3      Region start and 128-to-64-byte rotate, byte availability
4      Extract, first 16-way shift stage (steps of 1 bit)
5      Extract, 16-way stage of 16 bits and 2-way stage of 256 bits, width
       mask, operand select
6      Operators 1 and 2 of each pipeline
7      Operators 3 and 4 of each pipeline
8      Result select, transition match, exception priority, next index and
       offset, key writes and map update
=====  ===================================================================

Work that does not depend on the select, the size or the transition match
(copy bytes, value bytes, reach and availability flags) is done in cycles 4 to
7, so cycle 8 only selects and gates.

Every register of the context pipeline loads only in a cycle where its stage
holds a valid packet, so an idle cycle leaves the window flops unchanged. The
valid bits of the step pipeline and of the transition entries are reset. The
context and the other datapath registers are not.

The step number reaches ``nwl_stage`` and its two ``nwl_step`` instances as
the strap input ``i_step``, which ``nwl_top`` ties to the index of the stage.
It selects the table requests that the stage takes, raises the depth
exception in the last step and fills the step field of an exception. It must
hold still out of reset, and an assertion in ``nwl_stage`` checks this.
Because the stages differ only in this input, all twelve are one module and
one netlist. Static timing holds the strap of each stage at its constant, as
the tie cells do.

3.4 Output
----------

``nwl_out`` merges the two engines with a pointer that follows the dispatch
alternation, so results leave in sequence order without reordering storage.
The 64-entry result FIFO is built as two banks of 32 entries, giving two
writes and two reads per cycle. The bank outputs act as a prefetch stage.
The skid register alone sets how many of them move on in a cycle. Both move
behind an empty skid register, the oldest moves behind a skid register
holding one result, and none moves behind a full one. The FIFO control
therefore depends on flops only. A prefetched entry that waits is read again
in every cycle, so the bank outputs always show the entries from the head of
the FIFO and no register holds a copy.

The two oldest results behind the output are the skid entries followed by the
bank outputs. ``i_res_ready`` decides whether the output register or the skid
register takes them, so it drives only the two load enables. A skid register
holding one result gains the oldest bank output as its second result, in the
skid register while the output is held or in output lane 1 when the output
loads. Every load after a stall therefore presents two results whenever two
are waiting behind the output.

3.5 Configuration Port
----------------------

``nwl_cfg`` decodes the APB address and computes the read data in the setup
phase and registers the response, so ``o_pready``, ``o_prdata`` and
``o_pslverr`` leave from flops and register accesses keep zero wait states.
Register writes, interrupt clears and the start of an accepted table command
take effect at the end of the first access cycle from the write data captured
in the setup phase. Because ``o_pready`` is registered, the end of a table
command is predicted one cycle ahead. A CMD write then takes one wait state
for a write or a port table read and four for a step table read. ``o_irq`` is
registered as well.

A CMD write and a check start are accepted or refused in their setup phase
cycle. The verdict is formed from flops and the APB inputs, and a strobe
accepted in the same cycle only gates it at the end. An accepted strobe leaves
both banks in use, so it refuses the command or the start without further
terms. An accepted table write clears the COMMITTED and CHECKED bits of its
bank at the edge that ends the setup phase.

``nwl_cfg`` holds ``nwl_commit`` (section 3.6) and ``nwl_check``. The check
starts in the first access cycle of its start write, on the shadow bank of
that cycle, and reads the step tables through the same request port as CMD.
The two requests are multiplexed on the valid bit of the check request, which
is safe because CMD writes are rejected while the check runs. The read data
of the stages goes to both. The pulse that ends a check sets CHECK_DONE and
updates the bank state, so both read set from CHECK_CYCLES cycles after the
first access cycle.

Each ``nwl_stage`` registers a table request addressed to its own step before
it reaches the microcode macros and the transition entries, because the
request fans out from ``nwl_cfg`` to all twelve stages. A step table read
therefore returns its data TBL_RD_LATENCY (3) cycles after the request leaves
``nwl_cfg``, one cycle more than the RAM read itself (TBL_RAM_LATENCY).

3.6 Commit and Drain
--------------------

``nwl_commit`` holds the epoch, the per-bank state, the armed action,
COMMIT_CRC, COMMIT_STATUS, COMMIT_SEQ and the in-flight counts. Its state is
listed in the following table.

==================  ==========  ===================================================
State               Per         Updated by
==================  ==========  ===================================================
Epoch               block       An accepted strobe, which adds one
Committed           bank        Set by an accepted COMMIT for the shadow bank,
                                cleared by an accepted table write
Checked, passed     bank        Set by the end of a check of the bank, cleared by
                                an accepted table write
Check CRC           bank        The end of a check of the bank
In-flight count     bank        Stamped starts, drops and exits of the last step
Stamp lag           bank        Reloaded with STAMP_LAG while the bank is active,
                                then counts down
In use              bank        Registered: active, count not zero or lag not zero
==================  ==========  ===================================================

The CRC of the last check of each bank is kept, so that a COMMIT is
compared with the check of the bank it commits even when the other bank was
checked later.

The refusal reason is computed from flops in the order of the Interface
Specification, section 5.6. ACCESS_BUSY covers an accepted CMD write from its
first access cycle to its completion, and a check from the first access cycle
of its start write until it ends. ``i_commit`` and the local strobe are ORed
and gate the verdict at the end, which keeps the logic between ``i_commit``
and its flops short. The local strobe is flagged in the setup phase of a
COMMIT_CTRL write, so it is a single flop in the first access cycle.

The timing of an accepted strobe in cycle T is given in the following table.

======================================  =====================================
Event                                   Cycle
======================================  =====================================
Epoch seen by ``nwl_rx``                T + 1 (the beat of T keeps the old
                                        epoch)
``o_commit_done`` low                   T + 1
Start of the old bank's stamp lag       T + 1, running out after T + 8
Starts of the beat of T counted         T + 4
COMMIT_SEQ loaded with ``o_next_seq``   At the end of T + 2, read from T + 3
======================================  =====================================

``nwl_rx`` registers the epoch with the bus beat and reports the stamped
starts three cycles later, so the count of the old bank takes over from the
stamp lag four cycles before the lag runs out. The sequence counter of
``nwl_rx`` passes the starts of a beat at the end of the cycle after the
beat, so the first number after the beat of T is on ``o_next_seq`` in T + 2.
A read of COMMIT_SEQ set up in T + 1 or T + 2 returns the value of the
previous strobe.

``o_commit_done`` is registered from the next-cycle use of the next-cycle
shadow bank, so it equals the inverse of the shadow bank's IN_USE bit in every
cycle except the first after reset, in which it is still low. DRAIN_DONE is
raised in the cycle that loads ``o_commit_done`` high after an accepted
strobe. A REVERT accepted during a drain makes the draining bank active
again, and the drain then waits for the bank that was just active.

After reset bank 0 is active and uncommitted, so ``o_prog_ok``, the product of
PARSE_EN and the committed bit of the active bank, is low. Both terms are
flops, and ``nwl_rx`` registers the product with the beat.

4. Budgets
==========

4.1 Throughput
--------------

The bus carries 655 Gb/s at 320 MHz. Frames of 65 bytes at the worst segment
alignment need three segments each, so 400 Gb/s of them needs 451 Gb/s. Two
engines take 640 Mpps against 595.2 Mpps for 64-byte frames at 400 Gb/s.

4.2 Latency
-----------

The start-of-packet to result latency is given in the following table.

================================================  ==========
Part                                              Cycles
================================================  ==========
Input register, decode, capture and window FIFO   4 to 5
Dispatch and start table                          1
Twelve steps of eight cycles                      96
Result format and merge                           2
Result FIFO and output register                   2
Fixed total                                       105 to 106
Queueing in the window FIFO under the contract    0 to 9
================================================  ==========

The receive part takes one cycle more when the window continues into the next
beat. Each idle beat inside a window adds one cycle. The measured figures are
in the README.

5. Limits
=========

The limits of this design are listed in the following table. Each is a limit
of the specification.

===================================  ============================================
Limit                                Value
===================================  ============================================
Window                               128 bytes
Steps per packet                     12
Microcode words per step             16
Transition entries per step          32
Fields per step                      8, each up to 32 bits
Key                                  512 bits
Header map                           12 entries
Idle time inside a window            Four beats after the start beat
===================================  ============================================
