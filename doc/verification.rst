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
==================  ============================================================

4. Formal Proofs
================

Five proofs are run with SymbiYosys (``make formal``), reading the sources
with Yosys read_slang and running smtbmc with Bitwuzla. Every proof uses
k-induction, so it holds for every reachable state, and the FIFOs are proved
at their full sizes. Each proof of a FIFO or of dispatch follows one entry,
chosen freely by its number in arrival order, from its write to the output. A
cover run from reset shows that the checked situations are reached. An
undecided or timed-out task fails the proof. The proofs are listed in the
following table.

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
nwl_rx      No window FIFO drop and occupancy below 32 under the start rate,  2      16
            with nwl_wfifo at line rate
==========  ================================================================  =====  ======

The window FIFO proof leaves window bits 1023 to 8 out of its compares. The
result FIFO drop path is not reached by the cover run, because filling 64
entries takes about 35 cycles. The in-flight contract that nwl_cfg assumes
depends on nwl_rx and all twelve steps and is not proved. Each property also
has an SVA version that Verilator runs (``make formal-sim``).

The window FIFO contract proof (``make formal-contract``) reads ``nwl_rx``
with its window FIFO at full size and leaves the segment data unconstrained.
It assumes only the two rate rules of the traffic contract (Interface
Specification, section 3.1). A beat has at most four starts, and the deficit
never exceeds 16, where the deficit after a beat is the larger of 0 and the
deficit before it plus the starts of the beat less 2. This is the same rule as
at most 2n + 16 starts in any n consecutive beats. The FIFO issues two entries
a cycle whenever it holds them, because dispatch never stalls, so ``nwl_disp``
is not part of the proof. The induction needs one helper bound, which is also
proved: the FIFO occupancy, plus the windows in the capture register, the
pending window and the starts in the input register, never exceeds the
deficit plus 13. The occupancy therefore stays at 29 or below. The cover run
reaches a deficit of 16 at step 10 and an occupancy of 16 at step 11. The
harness is not part of ``make formal-sim``.

The same property runs as SVA in every simulation that contains ``nwl_rx``,
including all top-level tests. The checker ``nwl_rx_contract`` is bound into
``nwl_rx`` and follows the contract on the segment bus from reset. It counts
starts per beat and the deficit, and it flags a start inside an open packet,
an orphan segment, a packet shorter than 64 bytes and a window still
incomplete at the end of the fourth beat after its start beat. Idle segments
inside a packet are part of the contract and are flagged only when they delay
the window past that limit. Until the first break after reset, the checker
asserts that no window is dropped (``o_evt.fifo_drop`` of ``nwl_rx``, counted
as WIN_DROP) and that the FIFO occupancy stays below 32. After a break the
check is off until the next reset, because a drop with a gap count is then the
specified outcome (``top-win_overflow``). The contract traffic of
``unit-rx_contract`` fills the window FIFO to 18 entries.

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
