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

The Scapy set of the standard program holds 2,400 packets drawn from a fixed
seed. It mixes VLAN and QinQ stacks, MPLS stacks, IPv4 with options and
fragments, IPv6 with chains of extension headers and AH, TCP, UDP, RTP,
VXLAN with a whole inner frame, ARP, ICMP and ICMPv6. Frames are at least 64
bytes. Some are cut inside a header, often one byte either side of the end
of a header or of the bytes its word reads, and some long frames put such an
end at the window end. IHL and data offsets of 0 to 4,
RTP versions other than 2 and MPLS stacks with no bottom label by step 12
are included. The expected map is Scapy's dissection of the pcap as read
back, cut where the Programming Reference says the parse ends, and the way
it ends is checked against the model too.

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
                      packets of the simple program, 200 of the tunnel program
                      and 2,400 of the standard program, whose exception kinds
                      are also checked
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
                    first cycle after reset, and APB transfers cut by reset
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
top-scapy_std       The same for the standard program
==================  ============================================================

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
