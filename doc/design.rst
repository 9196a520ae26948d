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

==============  =========  =============================================================
Unit            Instances  Function
==============  =========  =============================================================
nwl_rx          1          Segment decode, window capture, stamps, contract breaks
nwl_rx_capture  1          Segment data, window data capture and assembly
nwl_wfifo       1          Window FIFO, 32 entries in four banks
nwl_disp        1          Strict alternation into the engines, port start table
nwl_stage       12         One header step of both engines
nwl_ucode       12         Microcode of one step, two banks, one read port per engine
nwl_secded_enc  288        SECDED code bits of one 64-bit chunk, for writes and decoders
nwl_secded_dec  216        SECDED check and correction of one chunk (microcode reads)
nwl_tcam        12         Transition table of one step, two banks, two match ports
nwl_step        24         Step datapath and control of one engine
nwl_loc         24         64-byte region select
nwl_ext         24         Eight field extractors
nwl_csum        24         Header checksum pass bits of every size
nwl_alu         24         Three operator pipelines and the result select
nwl_key         24         Key writes
nwl_out         1          In-order merge, result FIFO, gap count
nwl_cfg         1          APB registers, table access and interrupts
nwl_cnt         1          Event counters and the microcode error log
nwl_commit      1          Epoch, bank state, strobe, drain, in-flight counts
nwl_check       1          Shadow bank read, CRC-32 and consistency rules
nwl_check_crc   1          CRC-32 of one 384-bit entry a cycle
nwl_ram_sp      48         One-port RAM wrapper (microcode)
nwl_ram_tp      6          One-read one-write RAM wrapper (window and result FIFOs)
==============  =========  =============================================================

Types, record layouts and constants are in the package ``nwl_pkg``. RAMs sit
behind ``nwl_ram_sp`` and ``nwl_ram_tp``. A wrapper whose array holds more
than 4,096 bits tiles it in width and depth from ASAP7 macros, the one-port
fakeram7_64x28 for ``nwl_ram_sp`` and the one-read one-write
fakeregfile_32x46 for ``nwl_ram_tp``. Smaller arrays stay in flops. The same
tiling runs in simulation, where ``rtl/macro`` holds models of the two
macros, so every test exercises it. A microcode copy of 16 stored words of 432 bits
uses 16 fakeram7_64x28 macros, a window FIFO bank 24 fakeregfile_32x46 and a
result FIFO bank 18.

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
nwl_ucode   Decoded and registered by the step at cycle 2 and by the configuration
            read path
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

The segment data takes a path of its own through ``nwl_rx_capture``, which
holds the data half of the input and capture registers, the data of the
pending window and the window assembly. ``nwl_rx`` drives it with the lane
valids, the segment select of every window slot, the window length and the
pending window's slot use and loads, and adds the stamp fields of its own
capture register to the assembled data of each lane. It is a unit of its own
so that it can be laid out as a block (49,185 cells in ``make synth
SYN_TOP=nwl_rx_capture``). Its window data pins are placed at the heights and
offsets of the window FIFO write pins that they drive, and the two blocks sit
side by side in ``nwl_rx``.

The registers of ``nwl_rx_capture`` are listed in the following table.

=====================  ==================================================
Register               Load
=====================  ==================================================
``beat_any_r``         Every cycle, reset low, a copy of any segment valid
``beat_data_r``        Data of each valid segment
``cap_data_r``         Segment data of the beat, in a cycle after a beat
``cap_src_r``          Segment select of each slot, with the lane valid
``cap_len_r``          Window length of each lane, with the lane valid
``cap_pend_use_r``     Pending slots used by lane 0, with its valid
``cap_pend_load_r``    Pending slot loads, every cycle, reset low
``pend_data_r``        Data of the pending window's slots
=====================  ==================================================

``cap_len_r`` repeats the length field of the stamp register of ``nwl_rx``,
so that the bytes at and past the length are cleared from an input inside
the block. ``beat_any_r`` repeats the any-valid test of the input register of
``nwl_rx``, so that the data load takes no wire from the decode logic.

The window FIFO registers its drop report, so that no path runs from its
write lanes to its outputs. The report arrives in the cycle in which the
event register of ``nwl_rx`` holds the decode events of the beat that
completed the window, and ``nwl_rx`` adds the two at its ports. ``o_evt``
and ``o_inflight_dec`` therefore report a drop three cycles after that beat,
together with its other events. The gap carry, the write pointer and the
occupancy of the window FIFO are formed for each possible number of kept
lanes and selected by the keep decision, which shortens the paths from the
write lanes into these registers.

The read bank select of each read lane fans out to a four-way multiplexer on
every bit of the 1,094-bit entry. It is held in 18 copies, one for each
64 bits of the entry, so that no copy drives more than 64 multiplexer bits
and no register is added to the read path. The copies carry the keep
attribute, because synthesis would merge them into one register.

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
4      Extract, 3-way stage of 256 bits and 16-way stage of 16 bits, width
       mask, strided gather, checksum pass bit of every size
5      Extract, 16-way stage of 1 bit, operand select
6      Operators 1 and 2 of each pipeline
7      Operators 3 and 4 of each pipeline
8      Result select, checksum select by size, transition match, exception
       priority, next index and offset, key writes and map update
=====  ===================================================================

Work that does not depend on the select, the size or the transition match
(copy bytes, value bytes, reach and availability flags) is done in cycles 4 to
7, so cycle 8 only selects and gates.

Each of the eight extractors in ``nwl_ext`` shifts the region by the field
end ``b + w`` rather than by ``b``. The field then ends right-aligned in the
top word, and no width shifter is needed. The region is laid out in network
order with a zero word of 32 bits on each side, and a field that runs past
region bit 511 reads the lower zero word. Cycle 4 adds the field end and
selects by its upper six bits, first in a 3-way stage of 0, 256 or 512 bits
and then in a 16-way stage of 16-bit steps. A 32-bit field that ends
anywhere in a 16-bit word spans at most 47 bits, and only those 47 bits are
kept. The width mask clears the kept bits above the field, or all of them
for a disabled field, before they are registered. The register of an extractor holds 52 bits: the
47 slice bits, the low four bits of the field end and the touch flag. Cycle
5 shifts the slice in a 16-way stage of 1-bit steps and takes its top 32
bits as the field value. The touch flag is found in cycle 4 from the bytes
of ``b`` and ``b + w - 1`` and does not pass through the shifters.

The strided field of a word (Programming Reference, section 2.2) is gathered
in cycle 4 beside the extractors, from the control of the field that
``stride_field`` names. The region bits ``16m + b[3:0]`` for m from 0 to 31
are selected first, and this 32-bit vector is shifted down by ``b[8:4]``
with zero fill. Every element size is a multiple of 16 bits, so the value
bits are fixed taps of the shifted vector: every bit for 2-byte elements,
every second bit for 4-byte elements (16 taps) and every fourth for 8-byte
elements (8 taps). A tap past region bit 511 reads the zero fill. After the
width mask and the enable, the value replaces the slice of its field with a
fine shift of 15, which cycle 5 passes straight through, so the gather adds
no register. Its value leaves ``nwl_ext`` as the field value, so the operand
select of ``nwl_alu`` and the value writes of ``nwl_key`` both take it. The
touch flag of the strided field is cleared, and ``nwl_step`` leaves the
field out of the reach in cycle 2. Only ``stride`` and ``stride_field``, five
bits, are added to the cycle 3 register of the word.

CTZ (opcode 12) is one more term of each operator in cycles 6 and 7. The
lowest set bit of ``x | y`` is isolated, with the OR of the bits below each
bit written as its own reduction so that it maps to a tree, and its index is
encoded, with bit 5 set for an empty value. Each registered one-hot opcode
gains a bit, 18 flop bits per engine. ``make synth SYN_TOP=nwl_ext`` gives
21,836 cells, 416 flop bits and +410.6 ps of worst slack, against 20,332
cells, 416 flop bits and +439.7 ps before the gather, and ``make synth
SYN_TOP=nwl_alu`` gives 23,009 cells, 1,224 flop bits and +269.0 ps, against
21,513 cells, 1,206 flop bits and +269.1 ps before CTZ.

``nwl_csum`` checks the header checksum. The region is held by ``nwl_loc``
for cycle 4 only and the size is known only in cycle 8, so cycle 4 decides
the checksum for every size from 1 to 64 and cycle 8 selects one bit. The
region bytes are split into two lanes, the even bytes, which weigh 256 in
their 16-bit word, and the odd bytes, which weigh 1. A Sklansky prefix
network of five levels forms the running sums H and L of each lane, 13 bits
wide. A range of n bytes takes the running sums over its first ceil(n/2)
even bytes and floor(n/2) odd bytes, so the even byte of an odd n meets the
zero pad. The byte sum T = 256 H + L is below 2^21, and its end-around fold is 0xFFFF
exactly when T[15:0] + T[20:16] is 0xFFFF. That addition cannot carry, so the
check is the comparison T[15:0] == ~T[20:16] without a second adder, and a
zero or empty range (T = 0) fails it. Only the 64 pass bits and the count of
available region bytes are registered, and they are held until cycle 8. The
available bytes form a prefix of the region, which an assertion in
``nwl_step`` checks, so the count is a thermometer decode. In cycle 8 the
range touches an unavailable byte when the smaller of the size and 64 is
above the count.

Synthesized alone (``make synth SYN_TOP=nwl_csum``), ``nwl_csum`` has 11,072
cells and 280 flop bits, the pass bit of size 1 being constant. Under two
60% port budgets its worst slack was -1,007.0 ps, on the path from
``i_size`` to ``o_pass``. Its ports ``i_region``, ``i_size``, ``o_pass`` and
``o_touch_unavail`` connect inside the step and take their budgets from the
stage timing (section 4.3), and with them its worst slack is +329.0 ps. In ``make
synth SYN_TOP=nwl_stage`` the path from the region register of ``nwl_loc``
to the pass bits is the worst register-to-register path of the stage, with
+932.1 ps of slack, and the stage keeps its worst slack of +594.3 ps at
every strap value.

``nwl_step`` raises TRUNCATED or WINDOW for a range that touches an
unavailable byte in the slot of the size check, and CHECKSUM after
NO_PROGRESS, when ``csum_en`` of the word has come down the step pipeline
with the packet. A word without ``csum_en`` ignores both outputs.

Every register of the context pipeline loads only in a cycle where its stage
holds a valid packet, so an idle cycle leaves the window flops unchanged. The
valid bits of the step pipeline and of the transition entries are reset. The
context and the other datapath registers are not.

The microcode of a step is held in four copies, one per bank and engine, each
a ``nwl_ram_sp`` of 16 stored words of 432 bits (Programming Reference,
section 3.1). A table write passes the 384-bit word through six
``nwl_secded_enc`` instances and writes the stored word to both engine copies
of its bank. Three readers decode a stored word with six ``nwl_secded_dec``
instances each: engine 0, engine 1 and the configuration read, which uses
engine 0's copy. The decode sits between the macro output and the cycle 2
register of ``nwl_step``, so the step keeps its eight cycles and the block
its latency. A decoder XORs the stored code with the code of the stored data
and compares the syndrome with the 64 data columns and the eight unit
columns. Corrected data is never written back.

The interface of ``nwl_ucode`` that carries errors is listed in the
following table.

=========================  ===  ==================================================
Port                       Dir  Function
=========================  ===  ==================================================
o_rd_word                  out  Corrected 384-bit word of each engine, cycle 2
o_rd_ecc_uncorrectable     out  Uncorrectable error in the word, cycle 2
o_ecc_evt                  out  Registered event of each engine, cycle 3, for a
                                read with a corrected or uncorrectable error
o_cfg_rdata                out  Configuration read word, corrected, or the stored
                                data bits of all six chunks when uncorrectable
o_cfg_ecc                  out  Event of the configuration read, in the cycle of
                                ``o_cfg_rdata``
=========================  ===  ==================================================

An event (``nwl_ecc_evt_t``) is all zero for a clean read and holds the
corrected and uncorrectable flags, which never appear together, the chunk,
the bank and the index. A traffic read is made only for an ACTIVE packet,
so every traffic event belongs to a packet. ``nwl_stage`` passes both
engines' events out as ``o_ecc_evt`` and the configuration read event as
``o_tbl_ecc``, which is zero unless the stage answers a microcode read.
``nwl_top`` merges the twelve ``o_tbl_ecc`` outputs by OR, as it merges the
read data.

The microcode store of one step alone, synthesized with ``make synth
SYN_TOP=nwl_ucode`` at the ASAP7 slow corner against the 3125 ps clock, has
the figures in the following table.

=============================================  ===========================
Figure                                         Value
=============================================  ===========================
Cells                                          18,273
Flop bits                                      433
fakeram7_64x28 macros                          64, 114,688 bits
Clock edge to decoded traffic word and flag    1,162 ps
Clock edge to configuration read register      1,294 ps
Worst slack, 60% budget on every port          -134.1 ps
Worst slack, stage budgets (section 4.3)       +88.4 ps
=============================================  ===========================

The decode times include the 218 ps of the macro read. Under the 60% budget
the worst slack is that of the configuration request inputs
(``i_cfg_bank``, ``i_cfg_en`` and ``i_cfg_write``) to the address pins of the
16 macros of a copy, whose select fans out to 64 address buses and is not
yet buffered. In ``nwl_stage`` these inputs come from the request register
of the stage, so they take budgets from the stage timing (section 4.3).
The worst slack is then that of ``o_rd_ecc_uncorrectable``, which keeps the
60% budget.

The step number reaches ``nwl_stage`` and its two ``nwl_step`` instances as
the strap input ``i_step``, which ``nwl_top`` ties to the index of the stage.
It selects the table requests that the stage takes, raises the depth
exception in the last step and fills the step field of an exception. It must
hold still out of reset, and an assertion in ``nwl_stage`` checks this.
Because the stages differ only in this input, all twelve are one module and
one netlist. Static timing holds the strap of each stage at its constant, as
the tie cells do.

The flop bits of one step, with both engines and the step's tables, are
listed by group in the following table. They were counted by instance name
in the netlist of ``make synth SYN_TOP=nwl_stage``. The context pipeline
holds three fifths of them, because every context carries the 128-byte
window and the 512-bit key.

=============================  =========  ==========================================
Group                          Flop bits  Registers
=============================  =========  ==========================================
Context pipeline               29,563     Context of cycles 1 to 7, output context,
                                          valid and active bits
Word decode and step pipeline  2,282      Microcode word, its fields and step
                                          results of cycles 2 to 7 (``nwl_step``)
Locate                         1,152      Region and byte availability (``nwl_loc``)
Extractor                      832        Slices, field end low bits, touch flags
                                          (``nwl_ext``)
Checksum                       560        Pass bits and available byte count of
                                          cycles 5 to 8 (``nwl_csum``)
Key                            7,170      Copy and value bytes, byte owners, early
                                          key of cycles 4 to 7 (``nwl_key``)
Operators                      2,348      Operands, operator codes, partial results,
                                          result selects (``nwl_alu``)
Transitions                    5,663      Entries of both banks, read path
                                          (``nwl_tcam``)
Microcode                      427        Configuration read word and event, read
                                          address, traffic events (``nwl_ucode``)
Table request                  398        Request register (``nwl_stage``)
Total                          50,395
=============================  =========  ==========================================

Synthesis merges the read enable register of engine 0 in ``nwl_ucode`` with
the cycle 1 active bit of its ``nwl_step``, and the reverse for engine 1, so
each group counts one of the pair. The same run gives the stage 395,651
cells, 64 fakeram7_64x28 macros (114,688 bits) and a worst slack of
+530.4 ps at every strap value, on the path from ``i_ctx_valid`` to the read
enable of the microcode macros. The groups were counted before the strided
field and CTZ were added. With them, ``make synth SYN_TOP=nwl_stage`` gives
424,131 cells and 50,451 flop bits, against 415,840 and 50,395 in the run
before the change, and the same worst slack of +530.4 ps.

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

A setup phase sampled in reset is answered with ``o_pslverr`` and no wait
state, and the access cycle flag and the local strobe flag stay low. Such a
transfer therefore has no effect, even when its access phase is the first
cycle after reset. The command and check verdicts are still registered, so a
CMD write or a check start set up in the last reset cycle sets TBL_ERR.

An accepted command is loaded into the CMD register at the end of its setup
phase. A step table write and a port table access start at the end of the
first access cycle, so a reset in that cycle stops them. A step table read
has no effect on the tables and leaves in the first access cycle. Its word is
registered into DATA one cycle before the transfer ends, and that cycle also
loads ``o_pslverr`` when the stage reports the word as uncorrectable. The
response therefore still leaves from flops, within the four wait states of
the read.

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

``nwl_cnt`` holds the counters of the register map and ECC_LOG, and answers
the register read multiplexer of ``nwl_cfg`` with a hit flag and a word. It
registers every counted event on entry, including both sides of the result
handshake (``o_res_valid`` and ``i_res_ready``, which are ANDed after their
flops) and the strobe outcome, so ``i_res_ready`` and ``i_commit`` drive
flops only. The counters add the registered events in the next cycle, so an
event is seen by a read set up two cycles after it. The microcode read error
events of the 24 step engines come from flops in the stages and are used in
their own cycle for IRQ_STATUS and ECC_LOG. An error answer of a table read
is taken only in the cycle that a reset pipe of ``nwl_cfg`` marks as the
answer to a microcode read, which also supplies the step of the request, so a
read cut by reset is neither logged nor flagged.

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

3.7 Shadow Bank Check
---------------------

``nwl_check`` reads the 584 entries of one bank in the image order of the
Programming Reference, section 8.1, one entry per cycle, and computes the
image CRC and the consistency rules as the entries stream past. It holds no
copy of the image. ``nwl_cfg`` raises ``i_start`` for one cycle T, the first
access cycle of an accepted CHECK_CTRL start, and the check samples
``i_bank`` there. Its time is fixed whatever the image, as listed in the
following table.

==============================  =============================================
Cycle                           Event
==============================  =============================================
T                               ``i_start``, bank sampled
T+1 to T+8                      Port entries 0 to 7, taken from ``i_port_table``
T+9 to T+584                    576 read requests on ``o_tbl_req``, one per cycle
T+4 to T+587                    Entry data arrives, TBL_RD_LATENCY after its slot
T+590                           Last entry folded into the CRC and the rules
T+1 to T+599                    ``o_busy`` high
T+599                           ``o_finish`` high with ``o_finish_result``
From T+600                      ``o_done`` and ``o_result`` hold the result
==============================  =============================================

The ports of the check are listed in the following table.

====================  ===  ====================================================
Port                  Dir  Function
====================  ===  ====================================================
i_start               in   Start of a check, one cycle
i_bank                in   Bank to check, sampled with ``i_start``
i_port_table          in   Port start entries of both banks, from ``nwl_cfg``
i_bank_in_use         in   Banks in use, read by assertions only
o_tbl_req             out  Table read requests, all fields zero when not valid
i_tbl_rdata           in   Read data, TBL_RD_LATENCY cycles after the request
i_tbl_ecc             in   Error event of a microcode read, with its read data
o_busy                out  Check in progress, cycles T+1 to T+599
o_finish              out  Last cycle of the check, cycle T+599
o_finish_result       out  Result, valid with ``o_finish``
o_done                out  A check has completed, cleared by the next start
o_result              out  Registered result of the last completed check
====================  ===  ====================================================

A sequencer steps through the port entries, then through the sixteen words
and thirty-two transition entries of each step. Every slot, port entries
included, carries a tag of table, step and index down a TBL_RD_LATENCY deep
pipe, so a port entry meets the datapath in the cycle its read would have
returned. A port entry is read from ``i_port_table`` at that point, and a
transition entry is masked to its 87 bits before both are registered with
the tag. The requests never write, and their fields are zero between
requests so that ``nwl_cfg`` can merge them with its own.

The CRC is the reflected CRC-32 over the 384-bit record of each entry.
Because every record is 384 bits long, the state after a record is the old
state multiplied by a fixed 32x32 matrix, XORed with a data term that
depends on the record alone. Each bit of the data term is the XOR of the 173
to 209 record bits selected by its 384-bit row, and it is registered first.
The next cycle folds it into the state with the 32x32 matrix, so the loop
through the state register XORs only 12 to 20 state bits and the data term
per bit. Both matrices are computed at elaboration by constant functions of
``nwl_check_crc`` from the polynomial, and an elaboration check compares the
CRC of a sample record with its zlib value.

The rules are evaluated in the cycle after an entry is registered, and the
first failing entry is kept. Reachability is kept as two 16-bit sets, the
set of the current step and the set being built for the next. Port entries
fill the set of step 0. Each word records its header type and whether it is
live, that is valid and in the current set, and a word that is in the set
and not valid fails REACH. Each transition entry compares its type value and
type mask with the sixteen recorded types and adds its next index to the
next set when it is valid, continues and matches a live word. The last
transition entry of a step moves the next set into the current set, in the
same cycle, so the first word of the following step sees it. Steps 0 to 10
can add to the next set, and step 11 adds nothing.

The rules are listed with the terms the hardware uses in the following
table.

=====  =========  ============================================================
Rule   Name       Hardware term
=====  =========  ============================================================
1      REACH      Word not valid and its index in the current set
2      EXTRACT    Carry out of the 10-bit sum ``bit_off + width_m1``
3      COPY       Carry out of the 7-bit sum ``src + count_m1``
4      KEY        Carry out of the 7-bit sum ``key_off + count_m1``, with
                  ``count_m1[1:0]`` for a value write
5      OPCODE     Any opcode above 12
6      SOURCE     ``sel_src`` or ``size_src`` above 4, or the 6-bit ``src`` of
                  an enabled value write above 14
7      ACTION     Valid entry with action code 3
8      ECC        ``uncorrectable`` of ``i_tbl_ecc`` with the word's read data
9      STRIDE     ``stride`` not 0, and field ``stride_field`` not enabled or
                  the 12-bit sum ``bit_off + (width_m1 << (stride + 3))``
                  above 511
=====  =========  ============================================================

Rules 2 to 6 and 9 are taken only for valid words, so REACH never meets them
within one word, and the lowest failing rule of a word is found by a
priority chain, in which STRIDE comes after SOURCE. ECC stands ahead of the chain, so a word with an
uncorrectable error reports ECC alone.

The check reads a word through the same configuration read path as a CMD
read, which delivers it decoded. The read data is the corrected word, or the
stored data bits of all six chunks when a chunk is uncorrectable, and the
CRC takes it as delivered. The uncorrectable flag of ``i_tbl_ecc``, which
``nwl_cfg`` passes on from the stages, is registered with the entry. Such a
word records itself as not live, so no transition entry can reach the next
step through it. The flag adds no cycle, and the check keeps its
CHECK_CYCLES. The result holds RULE, STEP and INDEX of the first failing
entry, which are zero when the check passes.

Reset stops a check at once. The sequencer, the tag pipe, the first failure
and ``o_done`` and ``o_result`` are reset, while the entry data, the CRC data
term and the type records are not, because a start initializes or overwrites
everything that the result depends on. Assertions check that no request is
made while idle or to a bank in ``i_bank_in_use``, that no start arrives
while busy, and that every start gives exactly one ``o_finish``,
CHECK_CYCLES - 1 cycles after it. ``nwl_key`` asserts that an enabled copy
of a valid word of an active packet ends within region byte 63, which rule
COPY guarantees for a committed image.

The check alone, synthesized with ``make synth SYN_TOP=nwl_check`` at the
ASAP7 slow corner against the 3125 ps clock, has the figures in the
following table.

============================  ===========
Figure                        Value
============================  ===========
Worst slack, all endpoints    949.5 ps
Worst register-to-register    2518.7 ps
Cells                         6914
Flop bits                     773
============================  ===========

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

4.3 Port Budgets Inside a Step
------------------------------

A unit synthesized or laid out alone carries the port budget of the
Interface Specification, section 2.3, on every port: 60% of the period as
maximum delay and 10% as minimum delay. Inside a step, several ports of
``nwl_ucode``, ``nwl_tcam``, ``nwl_csum`` and ``nwl_key`` meet the step
logic or another unit rather than the block boundary, and some of them
carry paths from an input to an output, which cannot meet two 60% budgets.
Only those port groups, and four outputs of ``nwl_loc`` and ``nwl_alu``
that drive some of them, take their budgets from the timing of the stage.
The ports of ``nwl_top`` and of the units that connect to them keep the
block budget, and so does every other port of ``nwl_loc``, ``nwl_ext`` and
``nwl_alu``, which meet it alone.

The stage timing comes from ``make synth SYN_TOP=nwl_stage
SYN_KEEP_HIER=1``, which keeps the units as levels of hierarchy. Its timing
run reports the latest arrival A and the earliest required time R at every
port group, counted from the clock edge at the flops, as the worst over the
twelve strap values and both engines. One strap value does not suffice:
step 11 is the worst for the cycle 8 ports, by up to 33 ps, because its
depth check is live. The stage with its units kept has 426,790 cells,
50,578 flop bits and a worst slack of +525.5 ps at every strap value.

A boundary is split at t = A P / (P - (R - A)), with P = 3125 ps. This
stretches the worst path through the port to fill the period, so its slack
is shared among its parts in proportion to their delay, and a unit with a
path from input to output keeps its own share. An input takes t as its
maximum delay and an output P - t, so on a boundary with the step logic
the two sides add to one period.

Four of the inputs are driven straight from a unit that otherwise keeps the
60% budget and could deliver as late as 1250 ps: ``i_region`` of
``nwl_csum`` by ``o_region`` of ``nwl_loc``, and ``i_size`` of ``nwl_csum``,
``i_result`` of ``nwl_key`` and ``i_key`` of ``nwl_tcam`` by ``o_size``,
``o_result`` and ``o_select`` of ``nwl_alu``. Each of these outputs takes
P - t of the input it drives as its maximum delay, and its row gives the A
and R of that input, so the two sides add to exactly one period. The four
outputs leave from registers, ``o_size`` and ``o_select`` through the cycle
8 result select, so no input of either unit has a path to them, and every
input of both keeps the 60% budget. ``o_region`` also drives ``i_region`` of
``nwl_ext`` and ``nwl_key``, which keep 60%, so those boundaries take less
than one period. The other inputs of the table come from the step or stage
logic: ``i_apply`` of ``nwl_key`` from the exception priority, ``i_key`` of
``nwl_key`` and ``i_bank`` of ``nwl_tcam`` from the context register, and
the configuration inputs of ``nwl_ucode`` from the stage's table request
register.

The boundary of ``o_region`` and ``i_region`` is split at the middle of its
slack, t = (A + R) / 2, in place of the share above. ``o_region`` leaves
straight from the region register, so the share would give ``nwl_loc`` a
window of only 222 ps between its hold and setup checks at the output. A
unit laid out alone has a clock tree whose insertion delay differs between
BC and WC by more than that, so no hold repair could meet both checks.

The minimum delay is the earliest arrival at an input (89 to 240 ps after
the clock edge), or the hold requirement at an output negated (the output
may change from 8.5 to 238.9 ps before the edge). ``o_select`` of
``nwl_alu`` keeps the 10% budget, because its stage figure of 326.6 ps
would be looser. Every other minimum delay in the table is below the 10%
budget.

The budgets are listed in the following table. ``syn/nwl_top.sdc`` applies
them to the unit whose design name matches, and the layout flow carries them
into its own SDC (seen in ``make pnr-nwl_csum PNR_GOAL=synth``).

=========  ===============  ========  ========  ========  ========
Unit       Port             A (ps)    R (ps)    Max (ps)  Min (ps)
=========  ===============  ========  ========  ========  ========
nwl_ucode  i_cfg_bank       118.0     1742.3    245.7     99.8
nwl_ucode  i_cfg_en         239.4     1771.4    469.6     118.2
nwl_ucode  i_cfg_write      108.7     1805.8    237.9     94.3
nwl_tcam   i_bank           105.7     1682.9    213.4     90.8
nwl_tcam   i_key            476.7     1649.9    763.2     90.3
nwl_tcam   o_action         1131.9    2316.7    1301.9    89.6
nwl_tcam   o_hit            1094.1    2369.6    1276.4    112.4
nwl_tcam   o_next_index     1140.8    3033.1    233.0     41.5
nwl_csum   i_region         123.7     1443.5    783.6     90.0
nwl_csum   i_size           534.7     2049.5    1037.7    123.7
nwl_csum   o_pass           870.3     2447.7    1367.6    141.0
nwl_csum   o_touch_unavail  805.4     2436.1    1440.7    146.8
nwl_key    i_apply          1625.5    2810.8    2618.8    239.9
nwl_key    i_key            100.6     3030.7    1613.0    89.2
nwl_key    i_result         103.3     2677.1    585.7     89.9
nwl_key    o_key            1867.4    3056.3    110.9     37.2
nwl_loc    o_region         123.7     1443.5    2341.4    8.5
nwl_alu    o_size           534.7     2049.5    2087.3    81.9
nwl_alu    o_result         103.3     2677.1    2539.3    238.9
nwl_alu    o_select         476.7     1649.9    2361.8    312.5
=========  ===============  ========  ========  ========  ========

With these budgets ``nwl_ucode``, ``nwl_tcam``, ``nwl_csum`` and ``nwl_key``
meet timing alone (``make synth SYN_TOP=<unit>``), with worst slacks of
+88.4, +425.5, +329.0 and +164.5 ps, against -134.1, -1259.5, -1007.0 and
-1007.4 ps under the 60% budget. ``nwl_loc`` and ``nwl_alu`` meet timing
alone with +566.4 and +269.1 ps, against +566.4 and +755.9 ps before their
outputs took the stage budgets (``make synth-sta SYN_TOP=<unit>
SYN_PORTS=unit`` on the same netlists). ``o_region`` has +685.6 ps and
``o_select`` is the worst path of ``nwl_alu``.

The budgets are figures of the present netlist. A change of a step unit or
of the step logic moves A and R, so the stage run must be repeated and the
table written again.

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
