===========================
Newlyn-PRS Verification Plan
===========================

1. Approach
===========

The block has one transaction-level reference model, written in C from the
Interface Specification and the Programming Reference without reference to
the RTL. It reads the same text programs as the testbench, produces the APB
writes that load them, and returns the expected result of a packet from its
window, length, port and stamps. The top-level testbench is written in
SystemVerilog classes and calls the model over DPI. It scores every result by
sequence number. Where the model and the RTL disagree, the specifications
decide which is fixed.

Scapy builds the packets of the standard programs and dissects them on its
own, and its header offsets are compared with the header maps of the model.
The hardest units have their own testbenches with independent models:
``nwl_rx``, ``nwl_ext`` with ``nwl_alu`` and ``nwl_loc``, ``nwl_stage``,
``nwl_out``, ``nwl_disp`` and ``nwl_cfg``.

Every simulation runs with assertions on, from a random initial state
(``+verilator+rand+reset+2``) and on a fixed seed.

2. Top-Level Testbench
======================

The segment driver models a 400 Gb/s line, where a frame of L bytes takes
L + 20 bytes of line time and a beat carries 156.25 bytes of line time. It
packs frames into segments back to back or at a chosen start segment, inserts
idle segments and beats inside packets within the traffic contract, and breaks
the contract on request. The APB driver loads programs with the register
header. The result monitor applies ready backpressure in three modes (always
high, random, long stalls) and checks the lane rules. The scoreboard checks
every field of every result against the model, delivery in sequence order,
and the gap rule, and accounts for every packet at the end of a test. The
latency from the start beat to the first valid cycle of the result is
measured for every packet. A cycle watchdog fails a test that stops
producing results.

3. Tests
========

3.1 Unit and Model Tests
------------------------

The unit and model tests are listed in the following table.

====================  ==========================================================
Target                Checks
====================  ==========================================================
test-model            Program reader, encodings, APB sequence and the model's
                      outcome for every directed case, against hand-computed
                      values
test-scapy            Header maps of the model against Scapy's dissection, 390
                      packets of the simple program and 200 of the tunnel
                      program
unit-rx               Windows, stamps, gaps and in-flight counts for contract
                      traffic, idles inside packets and every contract break
unit-rx_contract      Contract traffic with the window FIFO no-drop assertion
unit-extalu           Every field offset and width, every operand, operation,
                      select and size source, region select at every offset
unit-stage            Table access, 30 directed step cases, 40,000 random
                      contexts at steps 0 and 11
unit-out              Merge order, lanes, result FIFO overflow, gap carry,
                      latency
unit-disp             Alternation and the start context of every start case
unit-cfg              Registers, byte strobes, table access, rejects, the
                      8-cycle lock after a disable, interrupts, counters,
                      commit refusal, reset during a table access
====================  ==========================================================

3.2 Top-Level Tests
-------------------

The top-level tests are listed in the following table. All of them load their
program over APB and score every result against the model.

==================  ============================================================
Target              Scenario
==================  ============================================================
top-linerate64      200,000 back-to-back 64-byte frames at 400 Gb/s, tunnel
                    program, ready high, no loss, latency at most 120
top-linerate65      200,000 65-byte frames at the worst alignment, as above
top-align           Every start segment
top-random_sizes    Random sizes with idles inside packets
top-backpressure    Random ready
top-res_overflow    Long ready stalls, result FIFO overflow, gaps, RES_DROP
top-gap_saturate    Gap saturation at 65535
top-win_overflow    Starts beyond the contract, window FIFO overflow, WIN_DROP
top-fifth_start     Fifth starts and surplus windows
top-open_start      Start inside an open packet
top-wait_timeout    Window incomplete four beats after its start
top-orphan          Orphan segments
top-reset_traffic   Reset in mid-traffic, then an APB access and a start in the
                    first cycle after reset
top-parse_toggle    Parsing disabled and enabled under traffic, NO_PROGRAM
top-regs            Register access, rejected table writes, unmapped addresses,
                    interrupt set, mask and clear
top-exc             Directed exception cases of the exception program
top-cases_simple    Directed cases of the simple program
top-cases_tunnel12  Directed cases of the tunnel program
top-break_mix       Random contract breaks mixed with normal traffic
top-map             Headers left out of the map between recorded ones
top-scapy_simple    Scapy packets of the simple program, header maps also
                    checked against Scapy's offsets
top-scapy_tunnel12  The same for the tunnel program
top-random_prog_1   Random program of seed 63 and 3,000 random packets
                    (section 3.3)
top-random_prog_2   The same for seed 81
top-random_prog_3   The same for seed 88
top-random_prog_4   The same for seed 94
top-random_prog_5   The same for seed 99
==================  ============================================================

3.3 Random Programs
-------------------

The generator ``dv/model/nwl_randprog.c`` writes a random program in the text
format from a seed, covering all sixteen words and 32 transition entries of
every step and all eight ports. It reads the file back with the program reader
and fails unless the image is the same. Words that have no text form are
written as raw lines. Every program is legal by the rules in the following
table, and anything the table does not restrict takes any value.

================  ==============================================================
Entry             Rule
================  ==============================================================
Microcode word    csum_en and bits 383 to 379 are zero, select and size sources
                  are 0 to 4, operations are 0 to 11, and the low four bits of a
                  value write source are 0 to 14
Transition entry  Action is 0 to 2
================  ==============================================================

Fields and key writes that are disabled, invalid words and invalid entries
may hold content. Value writes may set ``count_m1[3:2]`` and ``src[5:4]``,
which the step ignores. The shaping that makes packets run several steps is
listed in the following table.

================  ==============================================================
Entry             Shaping
================  ==============================================================
Header types      Six per program, one of them at times 0
Microcode word    3% invalid. Of the valid words, 90% keep every field that is
                  not look-ahead, and every copy, inside the first 1 to 16
                  region bytes, keep
                  look-ahead fields within 4 bytes beyond them, and take a size
                  of at least their reach, from C1, from a pipeline that ends
                  in AND C2 and ADD C1, or from ITE of two such pipelines. The
                  other 10% break one rule each: a field, look-ahead field or
                  copy anywhere in the region (at times across region bit 511
                  or byte 63, with a size that covers it in half the cases), a
                  C1 below the reach, a size of {C1, C0} or from an unshaped
                  pipeline, or look-ahead fields only (at times none enabled)
                  with a size of 0 to 5.
Transition entry  Up to four DONE entries for words without reach that select
                  C0, so that a size of 0 also ends without NO_PROGRESS. Then
                  6 to 28 entries of exact, masked or uncompared type and 1 to 4
                  select bits, or all 32 bits, often equal to the C0 of a word
                  of the step. 90% are valid, and their actions are CONTINUE,
                  DONE and REJECT in the ratio 88:6:6. A wildcard follows, with
                  CONTINUE in 85% of the steps, DONE in 8% and none in 7%.
Port entry        95% valid, random start index, start offset 0 to 24 in 75%,
                  25 to 127 in 15% and 128 to 255 in 10% of the ports, a
                  quarter of the last two at 127 and 128
================  ==============================================================

The seeds of the five tests are taken from 60 to 99 so that, by the
generator's own statistics (a third argument gives a packet count), their
programs together raise NO_PROGRAM and every step exception of this release
(UNKNOWN, TRUNCATED, WINDOW, MALFORMED, NO_PROGRESS and DEPTH).
The packets of a random test are random bytes of 64 to 300 bytes on random
ports, sent at line rate with 5% idle segments and ready held high. Each test
logs two METRIC lines, one with the exception kinds of the delivered results
and one with the number of steps each packet entered by the model, where DONE
or an exception at step ``s`` counts ``s + 1``. The model counts the steps
with ``map_en`` set in every word, which leaves the parse unchanged
(``dv/model/nwl_randdpi.c``).

``make sweep-random`` runs the same test for more seeds outside CI, by default
seeds 100 to 129 with 10,000 packets each (``SEEDS`` and ``SWEEP_PACKETS``
override them), and lists the failing seeds. For each failing seed it keeps
the program and the failing packets in case-file form in the build folder. A
failing seed is added to ``dv/tests/cases`` as a program and a case file with
its own directed test, listed in ``dv/tests/known_failures.txt`` until fixed.

4. Formal Proofs
================

Four blocks are proved with SymbiYosys (``make formal``), reading the sources
with Yosys read_slang and running smtbmc with Bitwuzla. Every proof uses
k-induction, so it holds for every reachable state, and the FIFOs are proved
at their full sizes. Each proof follows one entry, chosen freely by its number
in arrival order, from its write to the output. A cover run from reset shows
that the checked situations are reached. An undecided or timed-out task fails
the proof. The proofs are listed in the following table.

==========  ================================================================  =====  ======
Block       Properties                                                        Depth  Cover
==========  ================================================================  =====  ======
nwl_wfifo   Order, no duplicate, every kept entry read, exact drop count per  2      20
            bank, gap carry, occupancy 0 to 32
nwl_out     Order, no duplicate, drops only without room and youngest first,  3      10
            gap carry, lane rules, hold under backpressure, no drop with
            ready held high
nwl_disp    Packet n to engine n mod 2, one cycle later, exactly once         2      6
nwl_cfg     INFLIGHT equals packets counted in less those dropped or exited,  2      6
            no underflow, a CMD accepted only with nothing in flight
==========  ================================================================  =====  ======

The window FIFO proof leaves window bits 1023 to 8 out of its compares. The
result FIFO drop path is not reached by the cover run, because filling 64
entries takes about 35 cycles. The in-flight contract that nwl_cfg assumes
depends on nwl_rx and all twelve steps and is not proved. Each property also
has an SVA version that Verilator runs (``make formal-sim``).

5. Coverage
===========

``make coverage`` builds every testbench with Verilator line coverage, runs
every test once and merges the results. A line counts as covered when any
line or branch point of Verilator that names it is hit, and a branch is one
arm of an if, case or conditional operator. Assertion code under ``ifndef
SYNTHESIS`` and the RAM test backdoor are excluded, as listed in
``dv/coverage_waivers.txt``. The target is 90% of lines and branches.

The cover points of the plan are listed in the following table. They are not
yet written as cover properties, so the column gives what line coverage shows.

==============================================  ==============================
Cover point                                     Reached
==============================================  ==============================
Four starts in one beat                         Not isolated by a line
Fifth start dropped                             Yes
Window pending across a beat                    Yes
Window completed by the time-out                Not isolated by a line
Start inside an open packet, orphan segment     Not isolated by a line
Window FIFO overflow                            Yes
Window FIFO gap saturation                      No
Result FIFO full, and room for one of two       Yes
Result gap saturation at 65535                  Yes (top-gap_saturate result)
Output held under backpressure                  Yes
Every exception kind at the top level           All but ECC and CHECKSUM
Microcode read-back over APB at the top level   No (unit-cfg only)
Reset in mid-traffic                            Yes
==============================================  ==============================

6. Planned Tests
================

The following cases belong to parts that are not built yet. Each becomes a
directed test when its part is built.

======  ======================================================================
Case    Test
======  ======================================================================
DR-7    REVERT while a check or a table access to the target bank is in
        progress is refused
DR-8    A checksum range that touches an unavailable byte raises WINDOW or
        TRUNCATED and never CHECKSUM
R2-3    A table write to the old bank in the cycle of an accepted commit
        strobe, with a start in the same beat, is rejected
======  ======================================================================

7. Mutants
==========

Thirty one-line faults are drawn once from the RTL by ``scripts/mutants.py``,
half in control logic, and kept in ``dv/mutants/mutants.tsv`` with the test
that must catch each. ``make mutants`` applies each fault to a copy of the
tree and runs its test. A build error or a time-out is reported and never
counted as a kill.
In the current table 23 mutants are killed, two equivalent mutants are
waived, and five more are equivalent by reading but not yet proved with eqy,
so they are listed as open in the table and in the README.
