============================
Newlyn-PRS Verification Plan
============================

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
``nwl_rx``, ``nwl_ext`` with ``nwl_alu`` and ``nwl_loc``, ``nwl_csum``,
``nwl_stage``, ``nwl_out``, ``nwl_disp`` and ``nwl_cfg``.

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
it ends is checked against the model too. An MPLS step takes the labels that
section 7.5 of the Programming Reference gives it. The check walks Scapy's
label layers from the step's first label and stops at the first one whose S
bit is set and received, so the labels above the bottom label form runs of at
most 15 with one 0x12 entry at the first label of each run, and the bottom
label has an entry of its own. An S bit past the bytes received reads as zero
and makes the run 15 labels long. Scapy leaves a label that the packet cuts
as Raw bytes, from which the check takes the S bit when its byte is received.

The label stack set holds stacks of every depth from 1 to 40 labels, six
frames of each depth with an IPv4 or an IPv6 header and TCP or UDP after the
bottom label, behind up to two VLAN tags, padded short or long, and for each
depth that runs past 64 bytes one more frame cut inside the stack, 268
frames in all. The two line-rate sets hold 4,000 frames each of exactly 64
and exactly 65 bytes: Ethernet and 1 to 7 labels with an IPv4 header (and
UDP where it fits) in six frames of ten, 1 or 2 labels with an IPv6 header
in a quarter, and in the rest a stack of 8 to 40 labels that the frame end
cuts. Their maps and endings are derived in the same way.

A second Scapy set of the standard program, the checksum set, holds 800
frames of Ethernet and IPv4, plain or as the outer and inner headers of
VXLAN, with IHL 5 to 15 and VLAN tags. Each IPv4 header is left valid or, in
four cases of ten, spoilt by a flipped bit of a field other than the version,
IHL, length, fragment and protocol fields, by a zero checksum field or by a
random one. Frames are cut inside the headers or padded short or long. For
every IPv4 header whose checksum the program decides, the offsets file gives
Scapy's verdict, taken from Scapy's own checksum routine over the header
bytes. A result must carry CHECKSUM at the first header that Scapy calls
wrong, and no CHECKSUM where Scapy finds every checked header valid. The
verdicts of the 2,400-packet set are scored in the same way.

Every simulation runs with assertions on, from a random initial state
(``+verilator+rand+reset+2``) and on a fixed seed.

``make test`` runs every unit and top-level test on the plain builds, and
``make coverage`` runs them again on the coverage builds, which keep the
assertions on (``--assert``) and add line and user coverage points. ``make
ci`` runs each test once, on the coverage builds (``make test
TEST_BUILD=coverage``). The run gives the test's verdict, its PASS line is
counted, a failure fails the test phase, and a test of
``dv/tests/known_failures.txt`` is reported as a known failure, as in ``make
test``. The same run writes the test's coverage data, which the coverage
phase then merges and checks (``make coverage-report``), so no test runs
twice. The two-instance test ``top-multi2_commit``, the model self-test and
the Scapy check run as in ``make test``.

2. Top-Level Testbench
======================

The segment driver models a 400 Gb/s line, where a frame of L bytes takes
L + 20 bytes of line time and a beat carries 156.25 bytes of line time. It
packs frames into segments back to back or at a chosen start segment, inserts
idle segments and beats inside packets within the traffic contract, and breaks
the contract on request. The APB driver loads programs with the register
header. It starts no transfer in reset, except one that a test places in a
chosen reset cycle, whose access phase follows in the next cycle, in reset or
in the first cycle after it. The result monitor applies ready backpressure in
three modes (always high, random, long stalls) and checks the lane rules. The
scoreboard checks every field of every result against the model, delivery in
sequence order, and the gap rule, and accounts for every packet at the end of
a test. The latency from the start beat to the first valid cycle of the
result is measured for every packet. A cycle watchdog fails a test that stops
producing results.

Every test loads its program by the commit procedure of the Programming
Reference, section 8.3, and then sets PARSE_EN. The random programs are
written with the generator option ``--checked`` (section 3.3), because a
program that fails the check cannot be committed. The test tasks that make up
the procedure are listed in the following table. The directed tests of
table replacement use the same tasks.

==========================  ==================================================
Task                        Action
==========================  ==================================================
``load_bank(path, bank)``   Writes all 584 entries of the bank from the
                            model's APB list and records them
``run_check(status, crc)``  Starts a check of the shadow bank, polls
                            CHECK_STATUS across the end of the check and
                            compares PASS, RULE, STEP, INDEX and CHECK_CRC
                            with the model's rules and CRC of that bank
``arm(action, crc)``        Writes COMMIT_CRC, then COMMIT_CTRL.ACTION
``strobe_local()``          Writes COMMIT_CTRL.STROBE
``strobe_pin(delay)``       Drives ``i_commit`` high for one cycle, the given
                            number of cycles ahead
``expect_commit(ok, why)``  Reads COMMIT_STATUS and compares ACCEPTED and
                            REASON
``commit_program(path)``    Waits for STATUS.DONE, writes the whole program to
                            the shadow bank, checks it, arms COMMIT with the
                            model's CRC, strobes on either path and expects
                            the strobe to be accepted
``revert()``                Arms REVERT, strobes and expects acceptance
==========================  ==================================================

The commit reference of the testbench follows the Interface Specification,
sections 5.4 to 5.8 and 7, cycle by cycle. It is written from the
specification alone and holds the armed action, COMMIT_CRC, the epoch, the
committed and checked state of each bank with the CRC of its last check, the
check in progress, the accepted CMD write in progress and COMMIT_SEQ. In each
cycle it first completes a check whose CHECK_CYCLES (600) have passed, then
predicts the registers that a read with its setup phase in that cycle
returns, then judges a strobe of the cycle by the reason table, then judges a
CMD write or check start whose setup phase is in the cycle, and last applies
the writes whose first access cycle it is. The in-use state of the shadow bank
is taken from ``o_commit_done`` as observed, except in the first cycle after
reset, where the output still shows its reset value. Every CMD write and
check start is compared with the predicted PSLVERR, and every read of EPOCH,
COMMIT_STATUS, COMMIT_SEQ, BANK_STATUS, COMMIT_CRC, COMMIT_CTRL, CHECK_CTRL,
CHECK_STATUS, CHECK_CRC and of STATUS bits 1 and 3 with the predicted value.
The interrupt bits of these events are predicted too, and IRQ_STATUS is
compared at the end of every test.

Each packet is stamped at its start beat with the epoch and with ``prog_ok``,
which is PARSE_EN with a committed active bank. A strobe accepted in a cycle
changes the epoch for the start beats that follow that cycle. The expected
result is computed by the model with the bank of the stamped epoch, and the
epoch field of the result is checked. The reference also checks
``o_commit_done``. It must be high outside a drain, low in the cycle after an
accepted strobe, and it may rise no earlier than STAMP_LAG (8) cycles after
the old bank stopped being active and no earlier than the last packet of the
old epoch could have left the steps. That bound is the completion beat of the
packet's window, plus its wait in the window FIFO as specified, plus twelve
steps of eight cycles. The rise must come within 120 cycles of the strobe.

3. Tests
========

3.1 Unit and Model Tests
------------------------

The unit and model tests are listed in the following table.

====================  ==========================================================
Target                Checks
====================  ==========================================================
test-model            Program reader, encodings, APB sequences of both banks and
                      the model's outcome for every directed case, against
                      hand-computed values, the checksum cases of section 3.7
                      included. Image CRCs against zlib, every
                      check rule alone and at its bounds, reachability, version
                      stamps under mixed parses, and 200 seeds of legal and of
                      illegal rewrites for three programs. The Hsiao columns,
                      every single flip of a stored word corrected, double
                      flips in one chunk uncorrectable with the stored data
                      bits returned, ECC raised with type 0 at the marked
                      step, the reads reported per step, flips by engine and
                      read edge, and rule 8 with the CRC of the stored data
                      bits. Strided fields, CTZ and rules 5 and 9 as listed
                      below
test-scapy            Header maps of the model against Scapy's dissection, 390
                      packets of the simple program, 200 of the tunnel program,
                      and 2,400 of the standard program and 800 of its checksum
                      set, whose exception kinds and checksum verdicts are also
                      checked
unit-rx               Windows, stamps, gaps and in-flight counts for contract
                      traffic, idles inside packets and every contract break
unit-rx_contract      Contract traffic with the window FIFO no-drop assertion
unit-extalu           Every field offset and width, every operand, operation,
                      select and size source, region select at every offset
unit-csum             Checksum pass bit and range touch against a ones'
                      complement sum taken one word at a time: sizes 0 to 80
                      and ten sizes from 127 to 2^32 - 1 on directed regions,
                      every size against an availability cut at every byte,
                      and 40,000 random regions, half of them set to pass
unit-stage            Table access, 45 directed step cases (15 of them on the
                      header checksum and its exception order), 40,000 random
                      contexts at steps 0 and 11 with ``csum_en`` in a quarter
                      of the words, and 10,000 on a table of checksum words
                      that reach the checksum, half of them set to pass.
                      Twelve words of one copy
                      with a single and then a double stored error, flipped
                      through the RAM backdoor: the results of both engines,
                      the error events of every copy, CMD read data and its
                      event, and a clean word after a rewrite
unit-stage_exc_rank   The exception rank of the Programming Reference, section
                      5, at steps 0 and 11 in both banks. An invalid word with
                      fields, a copy and a checksum past the window raises
                      UNKNOWN at header offsets 100 to 300 and past winlen.
                      REJECT, a miss and the illegal action raise WINDOW for a
                      field across byte 127 or an offset of 128 to 300, and
                      TRUNCATED for a field or header end past winlen, and
                      UNKNOWN one byte before. A copy and a checksum range
                      across byte 127 rank WINDOW above REJECT
unit-check            Check timing, request order, CRC and first failure
                      against a reference, for passing images, every rule
                      alone, rule pairs, reachability, bounds, back-to-back
                      checks and a reset in mid-check. The words sit in
                      twelve ``nwl_ucode`` instances, written before each
                      check. A double stored error fails ECC at its step and
                      index, also in an invalid, a reached or an otherwise
                      failing word, with the CRC over the stored data bits.
                      Single errors pass with the clean CRC, and errors in
                      engine 1's copy are not seen
unit-secded           Chunk encoder against a reference written from the
                      Programming Reference, and the decoder for every single
                      error (72), every double error (2,556) and all 256
                      syndromes of 50 data words (all-zero, all-one, seven
                      one-hot and 40 random)
unit-out              Merge order, lanes, result FIFO overflow, gap carry,
                      latency
unit-disp             Alternation and the start context of every start case
unit-cfg              Registers, byte strobes, table access, rejects, CMD
                      verdicts in the setup cycle of an accepted strobe and in
                      the first cycle of a high ``o_commit_done``, reset of 1
                      to 3 cycles in a drain and in a check, interrupts,
                      counters, commit refusal, reset during a table access,
                      every counter with two events a cycle and its wrap,
                      ECC_LOG capture, clear and order, ECC interrupts,
                      PSLVERR of an uncorrectable CMD read. Transfers set up
                      in each cycle of resets of 1 to 5 cycles, alone and
                      back to back: writes of CTRL, IRQ_ENABLE, IRQ_STATUS,
                      COMMIT_CTRL (arm and STROBE), COMMIT_CRC, DATA, ECC_LOG,
                      a read-only register, CMD and CHECK_CTRL, reads of
                      mapped registers and an unmapped read and write. Each
                      completes with no wait state and PSLVERR, after which
                      every register holds its reset value, except TBL_ERR
                      after a CMD write or check start set up in the last
                      reset cycle. A microcode and a transition
                      CMD read set up in the first cycle after resets of 1 to
                      3 cycles, with ``i_psel`` low in reset, complete after
                      four wait states without PSLVERR or an assertion
unit-cfg_rules        The check through nwl_cfg on 27 images of one bank, each
                      CHECK_STATUS against the first failure worked out from
                      the rules: reachability through CONTINUE entries, the
                      type mask, DONE and invalid entries, rules 2 to 4 at
                      their bound and one past it, opcodes 11 and 12, sources
                      4, 5 and 15, action 3 in an invalid and a valid entry,
                      the lowest rule of a word, image order, an
                      uncorrectable check read of an invalid and of a reached
                      word with its ECC_LOG, and COMMIT refused with
                      CHECK_FAILED
====================  ==========================================================

The model keeps one image per bank and gives the testbench the CRC and the
first failing rule of each (Programming Reference, section 8), the APB writes
of a whole bank or of its changed entries, and two kinds of change for the
commit tests. A legal rewrite changes a constant, a select or type bit, a next
index, a key offset, a field offset or a port entry, or swaps two transition
entries or two unreachable words, and keeps every rule passing. An illegal
rewrite breaks one rule. Neither kind takes away the room for a version
stamp, and neither touches the stamp writes, constants or key bytes of a
stamped bank.

A version stamp makes a parse that mixes two table versions visible in its
key. Each step that holds a valid word is given its own key byte, and every
valid word of the step writes the version there with a one-byte value write
from a constant that the word does not read. The write uses a key write slot
that the word leaves disabled, and no later write of the word covers the
byte. No data write of a later step covers it either, so the byte keeps the
version of its step in every parse that completes the step, and a parse that
takes steps from two versions shows both. The stamp changes no other part of
a result. A step that raises an exception writes no key, so a mix that starts
at the failing step cannot be seen. A second stamp changes only the
constants.

When a program leaves no such byte, the stamp takes bytes from it. A key write
that starts at a taken byte is made to start one byte later, which keeps its
other bytes and its reach, and a one-byte value write is disabled. The tunnel
program keeps its whole key. The standard program gives up bytes 0, 1, 12,
14, 16, 20, 21, 36, 52, 57 and 60, and its step 11 stamp lands on byte 2. The
uses of a constant equal to another are moved to that one, which frees C2 of
the UDP word of the standard program. A word that has no disabled key write,
or reads all three constants and no two of them equal, runs without the stamp
write, and a program has no room only when none of its words takes the stamp.
The label stack word of the standard program (C0 0x4000, C1 1, C2 2) and word
6 of the exception program run unstamped. A mixed parse whose completed steps
on one side of the split are all unstamped words cannot be seen. For the
standard program's directed cases ``make test-model`` finds 510 mixed parses
visible and 20 that run only the label stack word on one side, and it
requires every mixed parse with a stamped step on each side to be visible.

The model gathers a strided field as the Programming Reference, section 2.2,
gives it, with bit ``i`` of the value taken from region bit ``b + 8Si`` and
least significant first. The strided value replaces the field's value as an
operand and as a value write source, a disabled strided field reads 0, and a
gathered bit of an unavailable byte or past region bit 511 reads 0. A strided
field touches no byte and has no reach, so it never raises TRUNCATED, WINDOW
or MALFORMED. CTZ (operation 12) returns the trailing zero bits of ``x | y``,
and 32 when both are 0. The check fails rule 5 on opcodes 13 to 15 only, and
rule 9 when ``stride`` is not 0 and the field named by ``stride_field`` is
disabled or gathers a bit above 511. Rule 9 is the last rule of a word, so
EXTRACT, OPCODE and SOURCE of the same word are reported ahead of it. The
self-tests of these outcomes are listed in the following table, each against
values worked by hand from the specification.

====================  ==========================================================
Group                 Cases
====================  ==========================================================
Reader                ``stride 2``, ``4`` and ``8`` on fields 0, 1, 6 and 7 with
                      their bits 383 to 379, a raw word with those bits set,
                      the CTZ name and code 12. Rejected are strides 0, 1, 3
                      and 16, a missing or repeated ``stride``, a second
                      strided field in a word, ``ctz`` in lower case and
                      operation code 16
Gather                Stride 4 with the bits of elements 0, 2, 5 and 14 set,
                      packets that end at bytes 4, 10 and 11, a region across
                      window byte 127 of a long packet, strides 2 and 8 with
                      the last bit at 511 with byte 63 received and not, bits
                      past 511, a disabled strided field, the same field
                      ordinary (which raises TRUNCATED) and stride code 0
                      with ``stride_field`` 0
Operators             CTZ of 0 and 0 (32), of 32, 4, 0x11110, 0x80000000 and
                      0x80000004, with the zero operand on either side
Label stack           Size ``4 x (CTZ((F0 | 1 << 14) | F3) + 1)`` for a first
                      bottom label at labels 0, 3 and 15 and for none among 16,
                      a stack that ends one byte short of its size, and
                      stacks of 1, 2, 15, 16, 17, 31 and 32 labels in 1, 2,
                      2, 2, 3, 3 and 4 steps with one map entry per step
Rules                 Rule 9 at every stride with the last bit at 511 and 512,
                      a disabled strided field, stride code 0 with an
                      illegal ``stride_field``, an invalid and an unreachable
                      word, and first failures against EXTRACT, OPCODE and
                      SOURCE of the same word, an earlier word and the
                      transition entries of the step before. Opcode 12
                      passes rule 5, and 13, 14 and 15 fail it
====================  ==========================================================

The random program generator writes programs that pass the check with the
option ``--checked``. It makes every reachable invalid word valid, keeps
enabled fields, copies and key writes in range and clears the upper source
bits of value writes. Without it the programs of seeds 63, 81, 88, 94, 99,
140, 141 and deep seed 153 all fail the check (first failures by rules 1, 2,
3, 4 and 6), so they cannot be committed. The option ``--room`` leaves key
write 3 disabled, reads C2 nowhere and keeps the key writes below byte 52, so
that a program takes a stamp without giving up key bytes. Both options
leave the random draws unchanged. ``make test-model`` checks seeds 63, 81,
88, 94, 99, 140, 141 and deep seed 153 with both options, and the stamps of
the ``--room`` programs under 256 random packets.

3.2 Top-Level Tests
-------------------

The top-level tests are listed in the following table. All of them commit
their program as in section 2 and score every result against the model with
the bank of its epoch.

========================  ============================================================
Target                    Scenario
========================  ============================================================
top-linerate64            200,000 back-to-back 64-byte frames at 400 Gb/s, tunnel
                          program, ready high, no loss, latency at most 120 and
                          its fixed part 105 at every parse depth (this section)
top-linerate65            200,000 65-byte frames at the worst alignment, as above
top-align                 Every start segment
top-random_sizes          Random sizes with idles inside packets
top-backpressure          Random ready
top-res_overflow          Long ready stalls, result FIFO overflow, gaps, RES_DROP
top-gap_saturate          Gap saturation at 65535
top-win_overflow          Starts beyond the contract, window FIFO overflow, WIN_DROP
top-win_overflow_commit   Window FIFO overflow as in top-win_overflow, with COMMIT and
                          REVERT strobes around the drops and a program in each bank
                          (section 3.6)
top-fifth_start           Fifth starts and surplus windows
top-open_start            Start inside an open packet
top-wait_timeout          Window incomplete four beats after its start
top-orphan                Orphan segments
top-reset_traffic         Reset in mid-traffic, then an APB access, a strobe and a
                          start in the first cycle after reset, NO_PROGRAM until
                          the next commit, reset during a check, and APB transfers
                          cut by reset
top-parse_toggle          Parsing disabled and enabled under traffic, NO_PROGRAM,
                          shadow bank read and written and active bank refused
                          with PARSE_EN either way, old bank refused while it
                          drains after a commit under traffic, microcode words
                          read back over APB
top-regs                  Reset values of every register, VERSION 0x00030000,
                          byte strobes, COMMIT_CTRL and CHECK_CTRL, CMD writes
                          refused by field range and for the active bank,
                          unmapped addresses, interrupt set, mask and clear, the
                          refusal reasons NOT_ARMED, NOT_CHECKED, NO_REVERT,
                          ACCESS_BUSY and CRC_MISMATCH, a check and an accepted
                          COMMIT with DRAIN_DONE and CHECK_DONE
top-exc                   Directed exception cases of the exception program
top-cases_simple          Directed cases of the simple program
top-cases_tunnel12        Directed cases of the tunnel program
top-break_mix             Random contract breaks mixed with normal traffic
top-map                   Headers left out of the map between recorded ones
top-scapy_simple          Scapy packets of the simple program, header maps also
                          checked against Scapy's offsets
top-scapy_tunnel12        The same for the tunnel program
top-scapy_std             The same for the standard program
top-cases_std             Directed cases of the standard program
top-linerate64_std        As top-linerate64, with the standard program
top-linerate65_std        As top-linerate65, with the standard program
top-random_prog_1         Random program of seed 63 and 3,000 random packets
                          (section 3.3)
top-random_prog_2         The same for seed 81
top-random_prog_3         The same for seed 88
top-random_prog_4         The same for seed 94
top-random_prog_5         The same for seed 99
top-contract_burst        Traffic contract at its edge, window FIFO backlog of 16,
                          no loss, latency at most 120 (section 3.4)
top-contract_burst_std    As top-contract_burst, with the standard program
top-contract_toggle       As top-contract_burst, with PARSE_EN flipped every 20 to
                          300 cycles while windows wait in the window FIFO
top-contract_bp           As top-contract_burst, with ready low for 50 to 600 cycles
                          and high for 20 to 300, result FIFO overflow
top-contract_queue_limit  As top-contract_burst, every result's window FIFO wait (its
                          latency less the beats to the completion of its window
                          and the fixed 105 cycles) at most 9 cycles, the queueing
                          of the Design Description, section 4.2 (section 3.4)
top-random_prog_bp        Random program of seed 140, random sizes and alignments,
                          ready backpressure and result FIFO overflow (section 3.4)
top-random_prog_bp_2      The same for seed 141
top-tunnel12_bp           Tunnel program under the ready patterns of
                          top-random_prog_bp, most packets parsed through step 11
                          (section 3.4)
top-random_deep_bp        Deep random program of seed 153 under the same ready
                          patterns (sections 3.3 and 3.4)
top-resume_rate           Stalls that hold one result and then a pair on the
                          output, with one result alone in the skid register and
                          the result FIFO full, resume rate (section 3.4)
top-reset_bp              Reset with ready low and the result FIFO full, an APB read
                          and a strobe in the first cycle after it, and reset in
                          the cycle where ready rises under a held result
top-reset_burst           Reset inside bursts at the contract edge with the window
                          FIFO deep, an APB read and a strobe in the first cycle
                          after reset and the burst running on through reset, four
                          times
top-apb_reset_setup       APB transfers set up in reset (Interface Specification,
                          sections 2.2 and 7): writes of CTRL, IRQ_ENABLE and
                          COMMIT_CTRL (COMMIT armed, and STROBE), reads of ID and
                          CNT_STARTS, a CMD write and a check start, each set up
                          in every cycle of resets of 2 to 5 cycles, complete
                          with no wait state and PSLVERR and leave every register
                          touched at its reset value, with TBL_ERR set only by a
                          CMD write or check start set up in the last reset
                          cycle. Then a STATUS read set up in the first cycle
                          after reset, microcode CMD writes completing in the
                          first reset cycle that leave the word as it was, a
                          commit and traffic
top-apb_reset_cmd_read    Six microcode words and six transition entries of bank 1
                          written valid with random data, then 18 resets of one to
                          three cycles with ``i_psel`` low, each followed by a CMD
                          read of one of them set up in the first cycle after reset.
                          Each read has exactly four wait states and no PSLVERR, and
                          DATA then holds the entry as written before the first
                          reset, with the valid bit of a transition entry cleared
                          by reset
top-prog_swap             Tunnel program, then a commit of the standard program
                          under traffic, a REVERT to the tunnel program, a commit
                          back to the tunnel program by its differing entries
                          only, whose CRC must equal the whole program's, and to
                          the standard program again in the other bank, microcode
                          read back after each partial change
top-inflight_exc          40 NO_PROGRAM packets with PARSE_EN set before any
                          commit, counted in bank 0, then 40 RX_ERROR and 40
                          parsed packets counted in bank 1 after a commit, each
                          group held with ready low, INFLIGHT read while they
                          arrive, and zero while their results wait past the
                          steps and after they are taken
top-commit_random64       500 random commits and reverts of the tunnel program
                          under back-to-back 64-byte frames at 400 Gb/s with
                          ready high (section 3.6)
top-commit_random65       The same with 65-byte frames at the worst alignment
top-cases_csum            Directed checksum cases of the checksum program (section
                          3.7)
top-cases_std_csum        Directed checksum cases of the standard program (section
                          3.7), also part of top-cases_std
top-scapy_csum            Checksum set of the standard program, header maps checked
                          against Scapy's offsets and exceptions against Scapy's
                          checksum verdicts (section 1)
top-random_csum           Random program of seed 174 with ``--csum`` and 3,000
                          random packets, half of them with valid checksums
                          (section 3.3)
top-multi2_commit         120 commit rounds on two instances with one ``i_commit``,
                          64- and 65-byte frames at line rate (section 3.9)
top-wdrop_lanes           Window FIFO overflow with every drop predicted, dropped
                          windows on start segments 1 to 7 and write lanes 2 and 3,
                          counters and INFLIGHT read under traffic (section 3.10)
top-wdrop_bp              The same under long and random ready stalls, window FIFO
                          and result FIFO drops in one gap (section 3.10)
top-wdrop_commit          COMMIT and REVERT strobes by ``i_commit`` in beats with
                          drops and before a window pending into such a beat, drains
                          judged by the predicted drops (section 3.10)
top-wdrop_long            150 rounds of bursts, contract traffic, ready stalls,
                          strobes and reads under traffic (section 3.10)
top-cases_spec            Directed cases of spec.nwl, whose outcomes come from the
                          Programming Reference and not from the model: sizes
                          with zero low bits, the order of UNKNOWN, WINDOW,
                          TRUNCATED and MALFORMED, region offset 63, WINLEN of 1
                          to 129 bytes, and the result record layout of the
                          Interface Specification, section 4.2, bit by bit
top-regs_strobe           Partial byte strobes on COMMIT_CTRL, CMD, IRQ_STATUS,
                          ECC_LOG and CHECK_CTRL
top-long_cut              A window of four segments whose packet a start ends
                          there, stamped long, and WINDOW at window byte 128
top-break_edges           Contract breaks that meet: fifth starts and surplus
                          windows next to time-outs and starts in open packets
top-ecc_triple            Three flips in one chunk of words read at steps 0, 5 and
                          11 by both engines under line-rate traffic (section
                          3.8)
top-scapy_mpls            Label stack set of the standard program, 1 to 40 labels,
                          header maps checked against Scapy's label layers
                          (section 1)
top-linerate64_mpls       20,000 back-to-back 64-byte frames of the 64-byte label
                          stack set at 400 Gb/s, the set sent five times, standard
                          program, ready high, no loss, every map checked against
                          Scapy, latency at most 120 and its fixed part 105 at
                          every parse depth (this section)
top-linerate65_mpls       The same with the 65-byte set
top-cases_lstack          Directed label stacks of the standard program, with the
                          MPLS steps of every stack checked by the test (this
                          section)
top-cases_lstride         Strided fields of strides 2, 4 and 8 and CTZ in
                          lstride.nwl, the last gathered bits at region bit 511,
                          gathered bits of bytes not received, CTZ of 0 and of
                          values with bit 31 set, every gathered value keyed
========================  ============================================================

A configuration port whose wait counter also counts the idle first cycle
after reset stops ``top-apb_reset_cmd_read`` in its first round on the
assertion ``a_wait_limit`` of ``nwl_cfg``, at the clock edge that ends the
read.

The read-to-result timing of the Interface Specification, section 5.9, was
checked with a monitor added to a copy of the top-level testbench, which is
not kept in the repository. In a run of ``top-linerate64`` every one of the
894,540 microcode reads of the 200,008 packets, at steps 0 to 11, was
followed by its result, first valid on ``o_res`` after the edge exactly
99 - 8k edges after the one that latched the read address.

The directed label stacks of ``top-cases_lstack`` are written by
``dv/tests/cases/lstack_cases.py``, which works out the outcome of each from
the Programming Reference, sections 2.2 and 7.5, and writes it above the
packet. They put the first bottom label at each of the elements 1 to 15 of
the first step, hold stacks with no bottom label among the first 16 labels,
end short packets inside a run, right after the bottom label and on either
side of its S bit, put stacks across byte 127 of longer packets with the
bottom label at 122 and at 126 (its S bit in byte 128), and bring a bottom
label to step 11. Besides the model's scoring, the test finds the stack of
every packet from its bytes, counts its depth D to the first bottom label
and takes ``1 + ceil((D - 1) / 15)`` MPLS steps at the offsets of the runs
and of the bottom label. It expects a 0x12 map entry at each of them, or,
where the packet does not let a step complete, WINDOW or TRUNCATED at that
step and the entries before it. A stop bit that is not received makes the
run 15 labels long. Stacks without a bottom label in the packet, and stacks
whose last step would be step 11, are left to the model. A run of the test
with the previous MPLS word, one label per step, in both the program and the
model, failed this check with 42 errors, the first on the stack of three
labels. The stacks of one and two labels, which take the same steps under
both words, passed it.

The Design Description, section 4.2, gives a fixed total of 105 cycles from
the start beat to the first valid cycle of the result, one cycle more for
every beat that the window takes after its start beat (a window continuing
into the next beat, or an idle beat inside it), and the queueing in the
window FIFO on top. The line-rate tests, ``top-random_prog_1`` to ``_5`` and
``top-random_csum`` keep the contract with ready held high, and in them every
result must take exactly 105 cycles plus its window beats and its queue wait,
both taken from the receive reference of section 3.4. A cycle of ready low
fails these tests. The scoreboard also records the latency and its fixed part
(the latency less the window beats and the queue wait) by the number of steps
that the model's parse of the packet entered, one more than the last step
entered. These tests fail unless results of at least two depths are recorded
and the fixed part of every depth is 105 cycles alone, so both programs and
every depth are held to the same figure. The range of the latency itself is
reported for each depth but not compared, because it depends on the window
beats of the few packets that some depths receive. The contract edge tests of
section 3.4 and the tests under ready stalls report the same figures without
the check. The contract edge tests are held by the queue limit of
``top-contract_queue_limit``, and under stalls a result can wait behind
results held by an earlier stall although ready was high in its own span.

The last runs gave the figures in the following table, from the METRIC lines
``latency_by_steps`` and ``fixed_checked`` of each target. Window beats and
queued give the results with at least one beat of window or cycle of queue
wait.

=====================  =======  ===================  =======  =====  ============  ======
Target                 Results  Steps entered        Latency  Fixed  Window beats  Queued
=====================  =======  ===================  =======  =====  ============  ======
top-linerate64         200,008  1 to 9, 11, 12       105-106  105    24,964        0
top-linerate65         200,008  1 to 10              105-106  105    49,602        0
top-linerate64_std     200,008  1 to 12              105-106  105    24,962        0
top-linerate65_std     200,008  1 to 12              105-106  105    49,602        0
top-linerate64_mpls    20,008   1 to 6               105-107  105    2,498         39
top-linerate65_mpls    20,008   1 to 6               105-107  105    4,963         27
top-random_prog_1      3,008    1 to 10              105-108  105    1,362         2
top-random_prog_2      3,008    1 to 12              105-108  105    1,257         5
top-random_prog_3      3,008    0, 1, 3 to 12        105-108  105    1,273         2
top-random_prog_4      3,008    1 to 12              105-108  105    1,304         4
top-random_prog_5      3,008    1, 4, 6 to 11        105-107  105    1,262         2
top-random_csum        3,008    0 to 3, 5, 7 to 12   105-108  105    1,294         3
=====================  =======  ===================  =======  =====  ============  ======

Every depth of every target showed a fixed part of 105 cycles. In the label
stack line-rate tests every one of the 20,000 Scapy maps was equal, no result
was lost, and 3,085 and 2,900 of the Scapy frames ended in TRUNCATED inside
a stack or its IPv4 header. Unlike the other line-rate tests, 39 and 27 of their results
waited in the window FIFO, each for the wait that the receive reference
gives it, so the fixed part stayed 105 cycles. Step 11 is
rarely reached at line rate by the tunnel program, whose 64- and 65-byte
frames entered all twelve steps in 3 results of ``top-linerate64`` and in none
of ``top-linerate65``. Deep parses are held to the figure by the standard
program's line-rate tests, with 1,558 and 1,604 such results, and by the
random programs. A copy of the testbench that added one cycle to the measured
latency of every result that entered all twelve steps, a deliberate test
fault, failed ``top-linerate64_std`` with 1,558 results off the figure and a
fixed part of 106 cycles for that depth.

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
Microcode word    csum_en (unless ``--csum`` is given) and bits 383 to 379 are
                  zero, select and size sources
                  are 0 to 4, operations are 0 to 11, and the low four bits of a
                  value write source are 0 to 14. With ``--stride``, bits 383
                  to 379 name an enabled field whose last gathered bit is at
                  most 511, and operations are 0 to 12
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

The option ``--deep`` of the generator shapes a program so that most packets
enter all twelve steps. Words are invalid in 1% of the cases, and 97% of the
valid ones keep every rule. The region offset is at most 4 and C2 at most 7.
Every step ends its transitions with a CONTINUE wildcard, entries are valid
in 97% of the cases, their actions are CONTINUE, DONE and REJECT in the ratio
96:2:2, and every port starts at an offset of 0 to 24. Without the option the
generator writes the same programs as before for every seed.

The option ``--csum`` sets ``csum_en`` on 35% of the valid words, drawn
after the rest of the program, so the other bits of every word are those of
the same seed without the option. Random bytes almost never sum to 0xFFFF, so
``top-random_csum`` gives half of its packets a valid checksum. The model
finds the step that raises CHECKSUM, and the last whole 16-bit word of its
range is rewritten so that the range sums to 0xFFFF. This is repeated up to
four times while the parse still ends in CHECKSUM, since the word can feed
the size or a select (``nwl_rand_csum_fix`` in ``dv/model/nwl_randdpi.c``).
Seed 174 was taken from seeds 160 to 195 because its program, by the
generator's statistics and with the rewrite applied to half the packets,
raises every step exception and CHECKSUM with ranges of odd and even size
and sizes above 64. The test fails unless the CHECKSUM results and the
rewritten packets are each at least 5% of the packets, and unless the last
range checked in a parse is, in at least 1% of the packets each, of odd size
and passing, odd and failing, even and passing, even and failing, and of a
size above 64. It logs these counts in a METRIC line.

The option ``--stride`` makes one field strided in 45% of the valid words,
drawn after the rest of the program and after ``--csum``, so the other words
of a seed are those drawn without it. The stride is 2, 4 or 8 bytes with
equal chance. The width is 1 to the largest that fits the region (32, 16
and 8 elements), and the largest in a quarter of the fields. The last
gathered bit is region bit 511 in 35% of the fields, 480 to 510 in 35% and
any bit that fits in the rest, and the look-ahead bit is random. Of these
words 70% also get a pipeline that counts with CTZ, in one of the three forms
of the following table, chosen with equal chance. Its first operand is
another field in 20% of the cases.

=====  =====================================================================
Form   Pipeline
=====  =====================================================================
Count  Strided field OR C0 (one bit of 16 in 70%, else 0), CTZ with ZERO or
       a field, then at times ADD C1 and SHL C2 (C2 0 to 3)
Shift  Strided field SHL C2 (31 in 40%, else 0 to 31), CTZ with ZERO or any
       operand, at times one more operation
Zero   ZERO or the strided field, CTZ with ZERO or any operand, at times a
       second CTZ
=====  =====================================================================

In 45% of these words the pipeline is the size source, and half of those
have every field made look-ahead and every copy removed, so that a count of
0 raises NO_PROGRESS on CONTINUE rather than MALFORMED. Otherwise the
pipeline is the select source in 30% of the words. With ``--stride`` and a
packet count the generator also prints the reachable words of each stride,
those that gather bit 511 and those whose size is a CTZ count, and the CTZ
operations of its parses by result (0, 1 to 14, 15 to 31 and 32), with both
operands 0, with bit 31 set and as NO_PROGRESS from a CTZ size. Without the
option the output is unchanged. The programs of seeds 63, 81, 88, 94, 99,
140, 141, 153, 174 and 100 to 109 were compared with ``cmp`` against those of
the generator before the option and are the same byte for byte. Each seed
was taken with no option, with ``--room``, ``--deep`` or ``--csum`` alone,
and with ``--checked`` alone or together with ``--room``, ``--deep``,
``--deep --room`` or ``--csum``, 171 programs in all.

The three tests of the following table run ``--checked --stride`` programs
with 3,000 packets each, in the way of the other random tests. Their seeds
are the first three from 500 whose programs, by the generator's statistics
over 10,000 packets, reach a word of every stride and one that gathers bit
511, compute CTZ results in all four ranges, with both operands 0 and with
bit 31 set, raise NO_PROGRESS from a CTZ size and end at least 10% of the
packets without an exception. The seeds were fixed before the first run.
The counts of the table were taken from the packets of each test, replayed
through the model, with CPU seconds of one run of each on the present
design.

=================  ====  ======  ========  ================  ===================  ===
Test               Seed  No exc  Strided   CTZ 0/1-14/       NO_PROGRESS          CPU
                                 reads     15-31/32          from a CTZ size      (s)
=================  ====  ======  ========  ================  ===================  ===
random_stride_1    505   435     6,796     1954/2573/0/379   3                    5.1
random_stride_2    513   764     5,066     1482/755/863/330  450                  5.1
random_stride_3    518   384     6,368     2436/1370/41/720  242                  5.1
=================  ====  ======  ========  ================  ===================  ===

Every result of the three tests equals the model's (``top-random_stride_1``
to ``_3``). Strided reads count the steps run by strided words, of which
807, 498 and 2,182 gather bit 511. The programs with and without ``--room``
also pass ``make test-model``. Because a committed program must pass rule 9,
no top-level test reads a disabled strided field or a gathered bit past
region bit 511. Those outcomes are checked by the model self-tests alone.

``make sweep-random`` runs the same test for more seeds outside CI, by default
seeds 100 to 129 with 10,000 packets each (``SEEDS`` and ``SWEEP_PACKETS``
override them), and lists the failing seeds. For each failing seed it keeps
the program and the failing packets in case-file form in the build folder. A
failing seed is added to ``dv/tests/cases`` as a program and a case file with
its own directed test, listed in ``dv/tests/known_failures.txt`` until fixed.

``make reseed-<test> RESEED="..."`` runs any top-level test outside CI with
other seeds and its other arguments unchanged, and keeps the log and any
packet dump of each seed in the build folder. On the present design seeds
3001 to 3015 passed in each of the backpressure, window FIFO drop and
checksum tests, and seeds 3001 to 3005 in the three random commit tests
(10,777,532 packets in the three). The floors of ``top-random_deep_bp`` and
``top-random_csum`` belong to their chosen programs, and most other
programs miss them, so those two are reseeded only in their traffic.

3.4 Contract Edge and Backpressure
----------------------------------

``top-contract_burst`` keeps the traffic contract at its edge. Every beat
carries as many starts as the two rate rules of the Interface Specification,
section 3.1, allow. From an empty deficit that is four 64-byte frames a beat
for eight beats, after which the deficit stays at 16 and each beat carries
two. A block lasts 8 to 40 beats and is followed by a pause of up to nine
beats that refills the bucket fully or in part. Frames are packed as densely
as the first free segment of the beat allows, which gives starts in segments
0, 2, 4 and 6, or in 1, 3, 5 and 7 behind a frame that straddles the beat. In
two of every three blocks the spare segments of a beat go at random to idle
segments and to frames of up to 224 bytes, and in half of the blocks the last
frame has its second segment up to four beats after its start beat. The
content is the protocol stacks of the other top-level tests, with MAC errors
on 1% of the frames. ``top-contract_toggle`` does the same while PARSE_EN is
flipped over APB, so that windows wait in a deep window FIFO across a change
of their stamp. ``top-contract_bp`` does the same under long ready stalls, so
that the result FIFO is full while the window FIFO is deep. Its drops are
judged as in ``top-random_prog_bp``, and CNT_WIN_DROP must stay at zero. In
the last run it delivered 1,584 of 3,600 packets and dropped 2,016 results,
all with ready low in their span, and no window.

The window FIFO occupancy is not visible at the ports, so the testbench
follows the FIFO as the Interface Specification, section 3.3, describes it.
Completed windows join a queue and two leave it in every cycle. The backlog
is the number left at the end of a beat, and the queue wait of a window is
its place in the queue divided by two. The test fails unless the backlog
reaches 16, the deficit bound. For every result the testbench also subtracts
the queue wait and the beats from the start beat to the completion of the
window from the latency. What remains is the fixed part of the latency, and a
spread in it would show a window FIFO that issues more slowly than
specified. The cover point ``c_wfifo_deep`` reads the occupancy inside the
RTL and is reached when 16 or more windows wait.

The last runs gave the figures in the following table. Each line is the
METRIC output of its make target.

======================  =======  ====  =======  ==========  ==========  =======
Target                  Results  Lost  Latency  Queue wait  Fixed part  Backlog
======================  =======  ====  =======  ==========  ==========  =======
top-contract_burst      3,362    0     105-113  0-8         105         16
top-contract_burst_std  3,668    0     105-113  0-8         105         16
top-contract_toggle     3,700    0     105-113  0-8         105         16
======================  =======  ====  =======  ==========  ==========  =======

The fixed part was 105 cycles for every result, so every window waited
exactly as long as the specified queue predicts, and the windows with a wait
of 8 cycles had 16 windows ahead of them in the window FIFO of the RTL.

``top-contract_queue_limit`` holds this wait to the queueing of at most 9
cycles that the Design Description, section 4.2, gives for traffic under the
contract. For every result the latency less the beats to the completion of
its window and the fixed 105 cycles of that section is the wait in the window
FIFO, and the test fails when it or the wait of the queue above exceeds 9
cycles. In its last run it delivered 3,406 results with no loss, a backlog
of 16 and waits of 0 to 8 cycles. A copy of the testbench with the limit set
to 7, a deliberate test fault, failed it with 1,615 results over the limit.

``top-random_prog_bp`` runs a random program (section 3.3) under result
backpressure. Its 6,000 packets are sent in six phases with the ready
patterns of the following table, on frames of 64 to 600 bytes (40% of them
within 96 bytes of the minimum and 1% jumbo frames), with 5% idle segments,
2% idle beats inside packets, 2% MAC errors and random fields on invalid
segments. The alignment is back-to-back, moves one segment per frame or stays
on a fixed segment, depending on the phase. Of the packets, 55% are the
deepest of four random candidates by the model's step count, 25% are random
bytes and 20% are the protocol stacks of the other tests.

=====  ===================================================  ===================
Phase  Ready                                                Alignment
=====  ===================================================  ===================
0      Random, 85% high                                     Back-to-back
1      Low for 100 to 800 cycles, high for 20 to 200        Moving
2      Random, 50% high                                     Fixed
3      Low and high for 1 to 6 cycles each                  Back-to-back
4      Low for 300 to 1,200 cycles, high for 100 to 600,    Back-to-back
       frames of 64 to 128 bytes
5      Random, 95% high                                     Moving
=====  ===================================================  ===================

Every result is scored by sequence number and every loss must show in the gap
of the next result. The testbench takes a result to reach the result FIFO 40
to 120 cycles after its start beat. The upper bound is the latency limit of
the Interface Specification, section 6. The specification states no shortest
latency, so the lower bound of 40 cycles is the testbench's own. A full FIFO
has room again within a few cycles of ready rising, because the stream then
drains two results a cycle and no more than two arrive. A loss is therefore accepted only when ready was
low in some cycle of that span. The packet path never stalls, so CNT_WIN_DROP
must stay at zero, and the loss count must equal CNT_RES_DROP. The test fails
unless at least one result is dropped. In the last runs
``top-random_prog_bp`` delivered 4,651 of 6,008 packets and
``top-random_prog_bp_2`` 4,688, and the 1,357 and 1,320 lost results were all
dropped with ready low in their span. The parse entered at most five steps
for the program of seed 140 and at most six for seed 141.

``top-tunnel12_bp`` and ``top-random_deep_bp`` run the same six phases with
programs that most packets parse through step 11. ``top-tunnel12_bp`` loads
the tunnel program and sends frames of at least 112 bytes. Of its packets,
10% are the directed cases of the tunnel program and the rest are the deepest
of four protocol stacks by the model's step count. ``top-random_deep_bp``
loads the program of seed 153 made with ``--deep`` (section 3.3) and sends
the packets of ``top-random_prog_bp``. For every delivered result the
testbench takes the steps entered from the model, and notes whether ready was
low between the start beat and the transfer and whether the result was held
on the output. A test fails unless step 11 was entered by at least 40%
(tunnel program) or 25% (random program) of the delivered results, by at
least 300 of them with ready low in their span, and by at least 20 that were
held on the output. The last runs gave the figures in the following table.

==================  =======  =====  ===========  =========  ====
Target              Results  Lost   Step 11      Ready low  Held
==================  =======  =====  ===========  =========  ====
top-tunnel12_bp     5,064    944    3,890 (77%)  3,651      785
top-random_deep_bp  4,937    1,071  4,354 (88%)  4,121      959
==================  =======  =====  ===========  =========  ====

The Interface Specification, section 4.1, states that the first cycle in
which ready is high again transfers the held lanes and that the stream runs
at two results per cycle from the next cycle while two or more results wait.
The
testbench logs ready and the valid lanes of every cycle and the cycle in
which each result was taken, and checks the rate at the end of the test. A
result whose start beat lies 120 cycles or more back has reached the result
FIFO, because ready enables only the output and skid registers and the
latency limit holds with ready high. In a run of ready-high cycles that
follows a low cycle, every cycle after the first must therefore show both
lanes for as long as two or more such results remain to be taken. The first
cycle shows the lanes held through the stall, which can be a single lane,
because held lanes must not change. The check fails if no stall ended with
two such results waiting. It runs in the tests of the following table, whose
figures are from the last runs (``make top-<name>``).

====================  =======  ===========  ==============  ========  =====
Target                Resumes  Single held  Cycles checked  Longest   Short
====================  =======  ===========  ==============  ========  =====
top-backpressure      738      0            307             14        0
top-res_overflow      7        0            1,141           224       0
top-contract_bp       5        0            506             187       0
top-random_prog_bp    35       4            207             66        0
top-random_prog_bp_2  5        3            200             59        0
top-tunnel12_bp       35       5            207             50        0
top-random_deep_bp    28       6            190             50        0
top-resume_rate       2        1            66              33        0
====================  =======  ===========  ==============  ========  =====

``top-resume_rate`` builds the case that the check first found. It holds one
result through a stall of 779 cycles, then a pair, and in both stalls a
single result reaches the skid register before a burst of 100 frames fills
the result FIFO. Before the skid register could take a second result from
the result FIFO, this test and ``top-tunnel12_bp``, ``top-random_deep_bp``,
``top-random_prog_bp`` and ``top-random_prog_bp_2`` showed a single result in
the cycle after the held lanes while 65 results were waiting.

3.5 Table Replacement
---------------------

The directed tests of table replacement place strobes, check starts and CMD
writes in chosen cycles and compare the registers after each with the values
that the Interface Specification, sections 5.4 to 5.8 and 7, gives for that
case. Each test runs its own scenario from reset. Unless stated otherwise the
tunnel program is loaded into bank 1 and the standard program into bank 0,
both are checked and committed, and 64- to 256-byte frames run at line rate,
so every accepted strobe changes the parse of most packets. Every result is
scored against the model for the bank of its epoch. The tests drive
``i_commit`` and the APB phases cycle by cycle, so that a strobe can fall in
the setup cycle or in the first access cycle of a transfer, and they check
that the strobe met the intended state (a drain in progress, a check running,
the number of starts in the beat) from the ports of that cycle. The tests are
listed in the following table.

========================  ============================================================
Target                    Scenario and expected outcome
========================  ============================================================
top-commit_four_starts    Accepted strobe, by ``i_commit`` or the local strobe, in a
                          beat of four starts. The five packets up to that beat keep
                          the old epoch, the next take the new one, COMMIT_SEQ names
                          the first of them, twelve times.
top-commit_pending        The same with a start in segment 5, 6 or 7 of the beat
                          before, whose window completes in the strobe beat, and with
                          the strobe in that earlier beat
top-commit_revert_drain   COMMIT of the draining bank refused with BANK_IN_USE, then
                          REVERT in the same drain accepted, six times
top-commit_check_busy     COMMIT and REVERT refused with ACCESS_BUSY and a strobe with
                          nothing armed refused with NOT_ARMED while a check runs, CMD
                          access and a second check start rejected. A strobe in the
                          last cycle of a check is refused with ACCESS_BUSY, and one
                          in the first cycle with CHECK_STATUS.DONE set is accepted.
top-commit_check_race     ``i_commit`` in the first access cycle of a check start is
                          refused with ACCESS_BUSY and the check ends with the model's
                          CRC. In the setup cycle it is accepted and the start is
                          refused with PSLVERR, CHECK_STATUS unchanged.
top-commit_cmd_race       ``i_commit`` in the setup cycle of a CMD write to the active
                          bank and to the shadow bank, and in the first access cycle of
                          each. Only the write to the shadow bank in the access cycle
                          is accepted, and its strobe is refused with ACCESS_BUSY.
                          Rejected writes are read back unchanged once the bank is the
                          shadow bank. COMMIT is then refused with NOT_CHECKED and
                          REVERT with NO_REVERT.
top-commit_pin_local      ``i_commit`` in the access cycle of a local strobe, with
                          COMMIT, REVERT and nothing armed. The epoch moves by one.
                          ``i_commit`` in the access cycle of the write that arms
                          COMMIT is refused with NOT_ARMED and leaves COMMIT armed,
                          and in that of a COMMIT_CRC write it compares the old CRC.
top-commit_refusals       NOT_ARMED (also for ACTION 3), NO_REVERT after reset and to
                          a bank never committed, NOT_CHECKED before a check and after
                          a write that follows it, CRC_MISMATCH. Each refusal leaves
                          EPOCH and BANK_STATUS unchanged and sets COMMIT_REFUSED.
                          COMMIT_CTRL reads the action written, 3 included, until the
                          strobe, and COMMIT_STATUS is compared in full.
top-commit_rule_reach     Check of a program that breaks one consistency rule. The
                          check names the rule, step and index of the following table,
                          the model finds the same, CHECK_CRC equals the model's CRC
                          and COMMIT is refused with CHECK_FAILED.
top-commit_rule_extract   As top-commit_rule_reach
top-commit_rule_copy      As top-commit_rule_reach
top-commit_rule_key       As top-commit_rule_reach
top-commit_rule_opcode    As top-commit_rule_reach
top-commit_rule_source    As top-commit_rule_reach
top-commit_rule_action    As top-commit_rule_reach
top-commit_copy63         A copy of region bytes 48 to 63 into key bytes 48 to 63
                          passes the check and is committed and parsed
top-commit_rule_stride    As top-commit_rule_reach, rule STRIDE on a strided field
                          that is not enabled
top-commit_rule_bit512    As top-commit_rule_reach, rule STRIDE on a last gathered
                          bit of 512
top-commit_rule_ctz       CTZ passes rule OPCODE, and the program is committed and
                          parsed as top-commit_copy63
top-commit_access_bank    CMD write and read of the active bank and write of the
                          draining bank rejected, entry read back unchanged. Without
                          traffic the drain length is measured, then a CMD read set up
                          in its last cycle is rejected and one set up in the first
                          cycle of a high ``o_commit_done`` is accepted.
top-commit_ready_low      Accepted strobe with ready held low. The drain ends while the
                          results wait, INFLIGHT reads zero, and the results keep their
                          epochs when ready rises.
top-commit_reset_drain    Reset in mid-drain, then ``i_commit`` and a COMMIT_CRC write
                          set up in the first cycle after reset. The strobe is refused
                          with NOT_ARMED, the write completes, EPOCH, BANK_STATUS and
                          CHECK_STATUS hold their reset values. Segments of a packet
                          cut by the reset count as orphans, and IRQ_STATUS shows
                          ORPHAN before its clear exactly when one came. Last come
                          six CMD writes that complete just before a reset.
top-commit_reset_check    The same with reset in mid-check, without the CMD writes
                          before reset
top-commit_irq            TBL_ERR, from a rejected CMD write and from a refused check
                          start, COMMIT_REFUSED, CHECK_DONE and DRAIN_DONE, each
                          enabled alone, raise ``o_irq`` in the expected cycle.
                          CHECK_STATUS read with its setup CHECK_CYCLES - 1 cycles
                          after the access cycle of the start shows BUSY, and at
                          CHECK_CYCLES it shows the result.
top-commit_cmd_busy       COMMIT and REVERT by ``i_commit`` in every access and wait
                          cycle of accepted CMD writes and reads of the shadow bank,
                          in each table, are refused with ACCESS_BUSY, and every
                          entry reads back as written. In the cycle after a read a
                          COMMIT is accepted, and after a write COMMIT is refused
                          with NOT_CHECKED and REVERT with NO_REVERT.
top-commit_lag_write      Without other traffic, a packet starts in the beat of an
                          accepted COMMIT. A CMD write of a changed entry to the old
                          bank, set up 1 to 9 cycles after the strobe in nine
                          rounds, is rejected, and the entry reads back unchanged.
                          Writes of another entry repeated after it are accepted no
                          earlier than STAMP_LAG cycles after the strobe or than the
                          packet could leave the steps, and within 120 cycles.
========================  ============================================================

The rule programs are ``dv/tests/cases/commit_*.nwl``. Each is a two-step
program with one failing entry, and each also holds an invalid word with every
other bit set and an invalid transition entry with action 3, which the check
must leave to the CRC. The failures to report are listed in the following
table.

=========  ===================================================  =====  ====  =====
Program    Failing entry                                        Rule   Step  Index
=========  ===================================================  =====  ====  =====
reach      Step 0 continues to word 5 of step 1, not valid      1      1     5
extract    Field at bit 500, 16 bits wide, and opcode 13 in     2      1     2
           the same word, so the lower rule is reported
copy       Copy of 16 bytes from region byte 49                 3      1     2
key        Value write of 4 bytes at key byte 62                4      1     2
opcode     Opcode 13 in pipeline 2                              5      1     2
source     Value write with source 15                           6      1     2
action     Transition entry 3 with action 3, ahead of an        7      1     3
           unreachable word of step 2 that breaks EXTRACT
copy63     Copy of 16 bytes from region byte 48 to key byte 48  -      -     -
ctz        Opcode 12 (CTZ) where the opcode program has 13      -      -     -
stride     Field 5 strided with stride 4 and not enabled        9      1     2
bit512     Field 5 strided with stride 4 from bit 64, 15 bits,  9      1     2
           so that its last gathered bit is 512
=========  ===================================================  =====  ====  =====

In the last runs all 21 targets passed. A drain without traffic took 9
cycles from the strobe to the rise of ``o_commit_done``
(``top-commit_access_bank``), and the drains with ready held low took 84 and
85 cycles (``top-commit_ready_low``). ``top-commit_four_starts`` and
``top-commit_pending`` each compared the epoch of 84 placed packets on their
own, besides the reference's scoring of every result.

``top-commit_cmd_busy`` and ``top-commit_lag_write`` passed in the last
runs. ``top-commit_cmd_busy`` placed 36 strobes inside CMD transfers, and in
``top-commit_lag_write`` the drains with one packet started in the strobe
beat took 102 and 103 cycles, with the first write to the old bank accepted
102 to 104 cycles after the strobe.

An event bit is taken to be seen from the cycle after its event, in
IRQ_STATUS and on ``o_irq`` alike, as section 5.1 of the Interface
Specification gives for reads. ``top-commit_irq`` therefore expects ``o_irq``
to rise in exactly one cycle for each bit. COMMIT_REFUSED rises in the cycle
after the strobe, CHECK_DONE in the cycle CHECK_CYCLES after the access cycle
of the start, and DRAIN_DONE in the cycle in which ``o_commit_done`` rises,
with an IRQ_STATUS read set up one cycle earlier still clear. TBL_ERR is set
at the end of the first access cycle of the refused transfer (Interface
Specification, section 5.5), so ``o_irq`` must rise in the cycle after it,
and an IRQ_STATUS read set up in that cycle, right behind the refused
transfer, must show the bit. The test checks this for a CMD read of the
active bank and for a check start set up four cycles after the access cycle
of an accepted one. After that refused start CHECK_STATUS must read BUSY
with PASS and BANK of the check before, because a running check keeps the
fields of the last completed one (section 5.8), and the running check must
end with a passing result.

``top-commit_refusals`` reads COMMIT_CTRL after every arming write and
expects the value written, ACTION 3 included. After every refused strobe it
compares the whole of COMMIT_STATUS, with ACTION 0 when nothing or ACTION 3
was armed (section 5.6).

At its end ``top-commit_reset_drain`` stops the traffic and places CMD writes
against reset, as section 2.2 of the Interface Specification gives for a
write that completes in the cycle before the first reset cycle. Each of six
rounds writes an old value to one random microcode word, one transition
entry and one port start entry of bank 1, which is the shadow bank before
and after reset, with the transition valid bit set. It then writes a new
value to one of the three, and reset is placed so that this write completes
one or two cycles before the first reset cycle, once for each table and each
distance. After reset the three entries are read back over CMD. The written
microcode word and port entry must hold the new value in both cases. The
written transition entry must hold its new value when the write completed
two cycles before reset and its old value when it completed in the cycle
just before reset. Every other entry keeps its old value, and every
transition entry reads with its valid bit clear.

With these checks in place ``top-commit_irq``, ``top-commit_refusals``,
``top-commit_reset_drain`` and ``top-commit_reset_check`` passed in the last
runs. A copy of the tests in which the new expectations were set to a wrong
cycle or value (a rise of ``o_irq`` one cycle early, ACTION 3 recorded as 3,
DONE set during a check, and the old and new values swapped for the writes
one cycle before reset) failed at every changed check.

3.6 Table Replacement Under Traffic
-----------------------------------

``top-commit_random64`` and ``top-commit_random65`` replace the tables 500
times under the line-rate traffic of ``top-linerate64`` and
``top-linerate65``, with ready held high. Both banks are loaded with the
tunnel program first. Each round then takes one of two paths.

* A REVERT in 12% of the rounds, where the shadow bank still holds a committed
  image.
* Otherwise a new image for the shadow bank. In 90% of these rounds the model
  rewrites one to four entries, legally in 88% of them and with one broken rule
  in the rest. A new version stamp follows every time, and only the entries
  that changed are written. The bank is checked, COMMIT is armed with the
  model's CRC and the strobe is sent by COMMIT_CTRL.STROBE or by ``i_commit``,
  at random. A failed check must be refused with CHECK_FAILED, after which
  the entries that differ from the active bank are copied back. In 3% of the
  passing rounds a wrong CRC is armed and must be refused with CRC_MISMATCH.
  After an accepted COMMIT, 8% of the rounds strobe a second COMMIT, which the
  drain must refuse with BANK_IN_USE, and 8% send a REVERT during the drain,
  which must be accepted.

After every accepted strobe the testbench reads the port table of the shadow
bank through CMD, back to back, until a read is accepted. APB takes two cycles
for a refused access, so the probe has a setup phase every other cycle. The
writable time is counted from the strobe cycle to the setup phase cycle of the
accepted read. The version stamp gives every step of the program its own key
byte that holds the version (section 3.1), so a parse that mixes two table
versions differs from the model. The test counts the parsed results that the
model would give differently with the other bank, and it fails when fewer
than one in ten would differ.

The test passes when every result equals the model for the bank of its
epoch, none is lost, every latency is at most 120 cycles, every drain meets
the bounds of section 2, and the longest writable time is at most 120 cycles.

``top-commit_random_long`` runs 300 such rounds under traffic whose packets
mostly pass through all twelve steps. The frames are 64 bytes long in 10% of
the cases and 128 to 256 bytes otherwise, at line rate with ready held high,
and 95% of them carry the tunnel stack, which the tunnel program parses to
the TCP or UDP header in step 11. Every new image starts from the tunnel
program, and one or two entries are rewritten in 30% of the image rounds
(legally in 88% of them), because nearly every legal rewrite of this program
ends most parses before step 11, and rewrites that pile up across rounds
soon end them in the first steps. Only the entries that differ from the bank
as written are sent. The other rules of the rounds are those above, and the
test has the same pass conditions. It also measures how far a fault in a
late step would show, in three ways:

* The model parses every packet once more with step 11 taken from the other
  bank, as a bank fault in the last step would, and the test counts the
  results that this parse changes.
* The steps entered by every delivered result are counted, and at least 40%
  of the results must enter step 11.
* In the epochs opened by a COMMIT, the test counts the results whose step 11
  stamp byte holds the version of their bank while the other bank holds
  another version. At least 30% of these results must show it, and at least
  one of those whose packet started within 120 cycles of the strobe, the
  longest a drain may last.

The bounds of 40% and 30% are the testbench's own.

The figures of the last runs are listed in the following table. Each is a
METRIC line of its make target.

======================  =======  =======  ============  ============  =======  =========  ===========  ========
Target                  Commits  Reverts  CHECK_FAILED  CRC_MISMATCH  Results  Sensitive  Drain        Writable
======================  =======  =======  ============  ============  =======  =========  ===========  ========
top-commit_random64     388      92       45            15            962,501  34%        9 to 103     103
top-commit_random65     379      91       51            12            944,430  34%        9 to 103     103
top-commit_random_long  255      45       11            6             233,004  94%        9 to 103     103
======================  =======  =======  ============  ============  =======  =========  ===========  ========

Sensitive is the share of parsed results that the other bank would change.
Drain is the time from an accepted strobe to the rise of ``o_commit_done``,
whose shortest value is that of the first commit, made before the traffic
starts. Writable is the longest writable time. The runs of
``top-commit_random64`` and ``top-commit_random65`` delivered every packet,
with latencies of 105 to 106 cycles, in about three and a half minutes each.
No packet of either run completed its parse, because a 64- or 65-byte frame
ends inside the tunnel stack. Every result is UNKNOWN or TRUNCATED, and the
rewrites move the share between the two from run to run. A result that is
TRUNCATED at a later step carries the version bytes of the steps before it.

``top-commit_random_long`` delivered every one of its 233,004 packets, with
latencies of 105 to 106 cycles, in 199 s and 217 s of run time on one core in
two runs. Besides the first commit, 300 strobes were accepted (17 REVERTs
during a drain) and 36 were refused with the predicted reason: 11 with
CHECK_FAILED, 6 with CRC_MISMATCH and 19 with BANK_IN_USE. Its late-step
figures are listed in the following table.

=========================================================  ==================  =====
Figure                                                     Results             Share
=========================================================  ==================  =====
Entered step 11                                            126,243 of 233,004  54%
Changed by a parse with step 11 from the other bank        119,502 of 233,004  51%
Step 11 stamp shows the version, COMMIT epochs             99,956 of 197,074   51%
The same, packets started within 120 cycles of the strobe  11,433 of 22,389    51%
=========================================================  ==================  =====

A testbench fault that delays ``i_commit`` by one cycle on its way to the
block, planted in a copy of the testbench, was caught by the 30-round run of
``top-commit_random64`` with 142 errors: epochs and version bytes of the
packets of the cycle after the strobe, and ``o_commit_done`` still high in the
cycle after it.

A fault in which both engines of step 11 read the microcode and transition
table of the other bank was planted in a copy of the RTL. On that copy
``top-commit_random64`` passed with the figures of the table above, since
none of its packets enters step 11. ``top-commit_random_long`` failed in its
first round, where the ``nwl_ucode`` assertion that configuration and traffic
never use the same bank fired, because step 11 read the shadow bank while it
was written. With that assertion also removed from the copy, the scoreboard
reported wrong key bytes, map entries, end offsets and exceptions in results
that entered step 11 from cycle 18,537 on, until an assertion of ``nwl_step``
on a copy reaching past the region stopped the run in its third round.

A subtler fault makes a step take its microcode and transition bank from the
block's active bank (bit 0 of EPOCH) instead of the epoch of its own context.
Such a step reads the wrong bank only for packets of the old epoch that reach
it after an accepted strobe. Configuration never reaches the active bank,
so the ``nwl_ucode`` assertion that configuration and traffic never use the
same bank cannot fire. The fault was planted in two copies of the RTL, one
for step 11 and one for step 6, each in both engines. No RTL assertion fired
in any run, and every failure was found by the scoreboard's compare with the
model for the bank of the epoch. The error counts are listed in the
following table.

==========================  =======  ======
Target                      Step 11  Step 6
==========================  =======  ======
top-commit_random_long      11,052   9,654
top-commit_random64         pass     145
top-commit_random65         pass     37
top-commit_four_starts      pass     134
top-commit_pending          5        79
top-commit_revert_drain     91       588
top-commit_check_busy       41       483
top-commit_check_race       88       648
top-commit_cmd_race         4        1,318
top-commit_pin_local        84       662
top-commit_access_bank      73       84
top-commit_ready_low        1        115
==========================  =======  ======

The other directed tests (``top-commit_refusals``, the eight rule programs,
``top-commit_reset_drain``, ``top-commit_reset_check`` and
``top-commit_irq``) passed on both copies, and the unchanged RTL passed every
``top-commit_*`` target with the same testbench. In ``top-commit_random_long`` the
first error of the step 11 copy came at cycle 19,177, 13 cycles after the
first strobe under traffic (cycle 19,164), in the key of a packet that had
started at beat 19,071 in the old epoch. The step 6 copy failed from cycle
19,217 after the same strobe. In the directed tests the first error came 14
to 106 cycles after the strobe before it, and 215 to 219 cycles after it in
``top-commit_ready_low``, whose results wait with ready low.

The two halves of the step 11 fault were also run alone. With only the
microcode bank wrong (mutant M41, section 7), ``top-commit_random_long``
failed with 10,391 errors from cycle 19,177, and the same eight directed tests
failed as in the table. With only the transition bank wrong,
``top-commit_random_long`` failed with 722 errors. The first came at cycle
131,753, 10 cycles after the strobe that opened epoch 116, in a packet of
epoch 115. Of the directed tests, ``top-commit_cmd_race`` (1 error),
``top-commit_pin_local`` (2), ``top-commit_revert_drain`` (3),
``top-commit_check_race`` (4) and ``top-commit_check_busy`` (10) failed, and
``top-commit_access_bank``, ``top-commit_ready_low``, ``top-commit_pending``
and ``top-commit_four_starts`` passed. The version stamp is written from
microcode constants, so a wrong transition bank shows only where the step 11
transition entries of the two banks differ. These are the rewritten entries in
``top-commit_random_long`` and the entries of the two programs in the directed
tests. ``top-commit_random64`` and ``top-commit_random65`` were not run on the
two halves, since none of their packets enters step 11.

``top-win_overflow_commit`` replaces the tables while the window FIFO drops
windows. Bank 0 holds the standard program and bank 1 the tunnel program,
which gets a new version stamp at every COMMIT. Bank 0 keeps its first image
and is made active again by REVERT, because a new stamp rewrites every
microcode word of the standard program. Each of the 40 rounds sends a burst of
24 to 40 beats with four 64-byte frames in every beat, so the FIFO fills after
16 beats and then drops two windows a beat. The armed action is strobed by
``i_commit`` in 75% of the rounds and by COMMIT_CTRL.STROBE otherwise, in one
of four places drawn at random: within three beats of the 16th beat of the
burst, within three beats of its last beat, between the two, or anywhere from
three beats before the burst to 16 beats after it. In 35% of the rounds a
second strobe follows 12 to 60 cycles later, either a REVERT, which a drain
must accept, or a COMMIT, which it must refuse with BANK_IN_USE. Once every
window of the old epoch has completed, the changed entries of the next image
are written to the shadow bank, the microcode of step 11 first. The first CMD
write is repeated until it is accepted, so a packet of the old epoch still in
the steps would read a new word. Eight frames under the contract follow each
burst and show its last losses in their gaps. CNT_WIN_DROP must then equal
the windows lost, INFLIGHT must read zero, IRQ_STATUS must hold WIN_DROP and
the bits that the commit reference predicts, and ``o_irq`` must be high with
WIN_DROP and DRAIN_DONE enabled and low once the bits are cleared.

The receive reference takes every completed window into its account of the
window FIFO, so under drops its bound on the last step exit of an epoch comes
too late and cannot judge ``o_commit_done``. In this test the scoreboard logs
every window as kept or lost, and after the run the kept windows are replayed
through a FIFO that takes each at its completion beat and issues two a
cycle. Each rise of ``o_commit_done`` must come no earlier than STAMP_LAG
cycles after the cycle that follows the strobe, no earlier than the replayed
issue plus twelve steps of eight cycles of the last kept packet of the old
epoch, and within 120 cycles of the strobe. The commit reference judges every
CMD access against ``o_commit_done``, every result is compared with the model
for the bank of its epoch, and every latency must be at most 120 cycles. The
test also fails unless some strobe falls within three beats of the first drop
of its burst, some within three beats of the last, some between them, some
burst drops windows of both epochs of its strobe, a REVERT is accepted and a
COMMIT refused during a drain, and one parsed result in ten would differ with
the other bank. These bounds are the testbench's own.

On the RTL of commit 631d673 the target passed in 21 s of CPU time on one
core, with a peak resident size of 29 MB. The same command with seeds 65 and
66 also passed. The figures of the target's run are listed in the following
table, each from a METRIC line.

=====================================================  ======================
Figure                                                 Value
=====================================================  ======================
Starts, windows dropped, results delivered             5,324, 1,298, 4,026
Strobes accepted, COMMIT and REVERT                    20 and 27
Strobes refused (COMMIT with BANK_IN_USE)              9
REVERTs accepted during a drain                        6
Round strobes at the first drop, at the last drop      10, 16
Round strobes between the drops, elsewhere             18, 22
Bursts that dropped windows of both epochs             19
Drain, strobe to the rise of ``o_commit_done``         9 to 117 cycles
Smallest margin over the replayed exit bound           6 cycles
Writable time, after probes refused in the drain       36 probes, at most 118
Latency of the delivered results                       105 to 120 cycles
=====================================================  ======================

The COMMIT count includes the commit that precedes the traffic. INFLIGHT is
read only when no packet is in flight, so a count that is one too low during
a drain shows only through an early rise of ``o_commit_done`` or a result that
differs from the model.

The nine simulated mutants of ``nwl_rx``, ``nwl_commit`` and ``nwl_cnt`` in
the mutant table (M02, M05, M17, M24, M30, M31, M45, M46 and M52) were also
run against this target, with their test column changed in a working copy of
the table. ``scripts/mutants.py run`` with MUTANTS_JOBS=1 reported all nine
killed, in 58 to 86 s of wall time each. The check that failed first was not
recorded.

3.7 Header Checksum
-------------------

The checksum program ``dv/tests/cases/csum.nwl`` has one word per checksum
situation, reached by its own port, and most of its sizes and selects are
read by look-ahead fields, so the packet bytes set the size of the range and
the action without adding reach. Its cases are written by
``dv/tests/cases/csum_cases.py`` into ``csum.pkts``, and the checksum cases
of the standard program by ``std_cases.py`` into ``std_csum.pkts``. Each
script states the outcome of every packet from the Programming Reference,
sections 2.7 and 5, and asserts the sums that the outcome relies on with its
own ones' complement sum. ``make test-model`` checks the model against these
outcomes, and ``top-cases_csum`` and ``top-cases_std_csum`` check the design
against the model. The cases are grouped in the following table.

===========  ==================================================================
Cases        Content
===========  ==================================================================
O1 to O12    Size from byte 0, with valid and one-bit-wrong ranges, sizes 3 and 63
             whose next byte would change the sum if it were added, size 1,
             size 0, size 64, size 65 with bytes 0 to 63 summing to 0xFFFF in
             a short and a long packet, size 255, a range cut by the packet end
P1 to P5     The same word at offset 70 of long packets, with ranges ending at
             window byte 127 and 128, a size of 65 cut by the window end
             (WINDOW ahead of CHECKSUM), and a 128-byte short packet
R1 to R6     Region offset 8 and size 20, so the range runs 8 bytes past the
             next offset. Bytes ahead of the range are not summed, and
             TRUNCATED and WINDOW are raised by the range alone
Q1 to Q10    CHECKSUM against UNKNOWN (REJECT and a miss), NO_PROGRESS, DEPTH
             and a valid chain of twelve headers, CHECKSUM at steps 0, 5
             and 11, an empty range with DONE
N1 to N4     CHECKSUM against MALFORMED
Z1 to Z2     A wrong checksum and a size of 200 with ``csum_en`` clear
A1 to A8     Size 20, with an all-zero header, a valid IPv4 header, checksum
             fields 0x0000 and 0xFFFF over words that sum to 0xFFFF, and a
             sum of 0xFFFE, all-ones headers, a header summing to 1
K1 to K18    Standard program, with a valid header, one bit wrong in the checksum
             field and in an address, a zero checksum field, a 60-byte header
             with options valid and wrong, VXLAN with the inner or the outer
             checksum wrong, both forms of a zero checksum, an all-zero
             header and IHL 4 (MALFORMED first), a non-first fragment with a
             wrong checksum, an inner header ending past the window in a
             long and a short packet, and one ending at byte 127
===========  ==================================================================

3.8 Counters and Microcode Errors
---------------------------------

Every top-level test ends, after its traffic has drained, by reading every
counter of the Interface Specification, section 5.7, and ECC_LOG over APB.
The testbench counts results at the output port in every cycle out of reset
that transfers a lane, in all and by exception kind, and clears its counts in
every reset cycle, so a pair taken in the first reset cycle is not counted.
The commit reference counts accepted COMMIT and REVERT strobes and refused
strobes since reset. The receive counters are compared as before. The ECC
counters, ECC_LOG and the ECC interrupt bits are expected to be zero unless
the test makes microcode errors. ``top-regs`` also checks VERSION 0x00030000,
the reset value and read-only behaviour of the new registers, the clearing
of ECC_LOG, the unmapped gaps at 0x0B4 to 0x0BC and 0x0EC, and CNT_COMMIT and
CNT_REFUSED after its strobes.

The ECC tests run the program ``dv/tests/cases/ecc12.nwl``, in which every
packet reads one of two words at each of the twelve steps. A flip is made in
the test phase of a cycle through the RAM backdoor of one engine's copy of a
word, and the model records it with that cycle's rising edge. When the
monitor first sees a packet's result in cycle T, its read of step k latched
its address at edge T - 100 + 8k (Interface Specification, section 5.9). At
that time the scoreboard parses the packet again with the flips of its bank
and engine made at or before the edge of each step's read. A word with an
uncorrectable chunk raises ECC at that step with type 0, and every other
result must equal the clean parse. The engine of a packet is its dispatch
order since reset modulo 2. Each read with an error counts towards
CNT_ECC_CORR or CNT_ECC_UNCORR and sets its interrupt bit, and the first
error by read edge, step and engine after a clearing write is the expected
ECC_LOG. The ECC tests are listed in the following table.

=====================  ============================================================
Target                 Scenario
=====================  ============================================================
top-ecc_single_data    64-byte frames at 400 Gb/s, ready high. One data bit of a
                       random chunk and word flipped in the active bank at steps
                       0, 5 and 11, in engine 0's copy and then engine 1's, for
                       600 cycles each, then flipped back. ECC_LOG and IRQ bit 9
                       are read during the flip, ECC_LOG is cleared under errors
                       and read again, and CNT_ECC_CORR is read 240 cycles after
                       the flip back. A last phase flips the word at step 5 in
                       both copies. No result may change
top-ecc_single_code    The same with one code bit
top-ecc_double_data    The same with two data bits of one chunk. Every packet of
                       the engine that reads the word during the flip raises ECC
                       at that step, with IRQ bit 10 and CNT_ECC_UNCORR
top-ecc_double_code    The same with two code bits of one chunk
top-ecc_cmd_read       CMD reads of the shadow bank at steps 0, 5 and 11 with one
                       or two data or code bits flipped in engine 0's copy. A
                       single flip returns the written word. A double flip
                       completes with PSLVERR, DATA holds the stored data bits
                       and TBL_ERR stays clear. IRQ bit 9 or 10 and ECC_LOG with
                       TABLE set are checked each time. A double and a single
                       flip in engine 1's copy are not seen
top-ecc_check          A check of the shadow bank with one data bit flipped passes
                       with the clean CRC. With a second bit of the same chunk it
                       fails rule 8 at that step and index with the CRC of the
                       stored data bits, and COMMIT is refused with CHECK_FAILED.
                       With one bit again the bank is committed, and 2,000 cycles
                       of line-rate traffic read the corrected word
top-ecc_triple         Three data bits of chunk 0 flipped in words read at steps
                       0, 5 and 11 by both engines under line-rate traffic, so
                       that the decoder corrects a fourth data bit, corrects a
                       code bit, or finds the word uncorrectable. Each packet
                       parses the word as decoded (Programming Reference,
                       section 3.1)
=====================  ============================================================

Each traffic test ran 15,204 packets through 16 flips (seven phases, the
last one in both copies) with every result scored. The reads with an error,
as counted by the design and the testbench alike, and the ECC results of the
last run are listed in the following table.

=====================  ===========  =============  ===========
Target                 Corrected    Uncorrectable  ECC results
=====================  ===========  =============  ===========
top-ecc_single_data    3,107        0              0
top-ecc_single_code    3,123        0              0
top-ecc_double_data    0            3,054          3,054
top-ecc_double_code    0            3,154          3,154
top-ecc_check          936          0              0
=====================  ===========  =============  ===========

``top-ecc_double_data`` and ``top-ecc_check`` were also run on the SECDED
store without the counter unit. There every result, CHECK_STATUS and
CHECK_CRC shown matched, and the errors shown were reads of the registers
that the counter unit adds. A clearing write of ECC_LOG
that meets errors is checked only for its outcome, a log that holds an error of the flipped word. The cycle in which
the log takes a traffic error is not given relative to the read, so the
testbench cannot tell whether an error in the exact cycle of the write was
kept.

3.9 Several Instances
---------------------

``tb_multi`` holds two or eight instances of nwl_top (parameter INSTANCES)
on one clock, and checks the commit procedure for several instances of the
Programming Reference, section 8.4. Each instance has its own reset, segment
bus, result stream and APB port, and its own copy of the drivers, commit
reference, receive reference and scoreboard of section 2, with its own seed.
The chip part of the testbench drives the one ``i_commit`` of all instances
and waits for the AND of their ``o_commit_done`` outputs before every round.
Every cycle, each instance's commit reference must see the strobe exactly
when the chip drives it.

nwl_top is verilated and compiled once, as a Verilator hierarchical block
(``hier_block -module "nwl_top"``), and the testbench holds that one model
however many instances it has. Verilator 5.052 refuses a hierarchical block
with delays under ``--timing``, and the ``##`` cycle delays of the nwl_top
assertions count as delays, so the block is verilated with ``--no-timing``.
Its 130 assertions are compiled in. The cover points of ``nwl_cover.sv`` are
bound into nwl_top and are left out of this build.

The C model holds one context per instance, up to eight, each with two bank
images and its own APB write list, and ``nwl_model_context`` selects one.
Calls made without it use context 0, so the other testbenches are unchanged.
The testbench of instance i runs on a copy of the clock delayed by
(i + 1) x 10 ps. No two instances then act in the same time step, and each
instance selects its context at the start of each of its time steps and on
entry of every task that reaches the model.

The traffic of each instance follows its index, as listed in the following
table. Ready is held high, and the frames are at line rate except where a
start segment is chosen or idle segments are inserted.

========  ===============================================================
Instance  Traffic
========  ===============================================================
0, 6      64-byte frames at line rate
1, 4      65-byte frames at line rate
2         128 to 256 bytes (10% of 64 bytes), 95% tunnel stacks, at line
          rate, every image started from the program as in
          ``top-commit_random_long``
3         64 to 400 bytes, start segment moving by one every frame
5         64 to 1,518 bytes, 10% small, idle segments in 5% of the gaps
7         64 to 600 bytes, idle segments in 5% of the gaps, random control
          bits on idle segments
========  ===============================================================

All instances commit the tunnel program through one strobe and then load it
into the other bank. Each round then waits for the AND of ``o_commit_done``
and a random 0 to 199 cycles, and takes one of the following kinds.

* Commit, in the rounds not listed below. Every instance rewrites its shadow
  bank with its own seed as in section 3.6, stamps the round's version,
  checks the bank and arms COMMIT with the model's CRC, and all accept the
  strobe. In 5% of these rounds a second COMMIT is strobed during the drain
  and refused by every instance with BANK_IN_USE, and in 10% a REVERT is
  strobed during the drain and accepted by every instance.
* Revert, in 12% of the rounds where every shadow bank holds a committed
  image. Every instance accepts.
* Mixed, in 15% of the rounds. One instance out of two, or three out of
  eight, refuse: one not armed (NOT_ARMED), one with an illegal rewrite
  (CHECK_FAILED) and one armed with a wrong CRC (CRC_MISMATCH). The refusals
  are given to random instances, and with two instances the kinds take turns.
  Then the recovery of section 8.4 runs to its end, a revert or a recommit
  at random.
* Four starts, every tenth round. Traffic is held on every instance until
  its bus is empty, then every instance gets one packet in the beat before,
  four in one beat and two in the beat after, and the strobe falls in the
  beat of four starts. The five first must keep the old epoch, and
  COMMIT_SEQ must name the sixth.

The checks of every strobe and round are the following.

* Each instance accepts or refuses as planned and as its commit reference
  predicts, and COMMIT_STATUS shows the reason. EPOCH advances by one on
  acceptance and keeps its value on a refusal.
* The result whose sequence number an accepting instance reads from
  COMMIT_SEQ carries the new epoch, and the result before it, with the
  sequence number one lower, an older one.
* Every result equals the model for the bank of its epoch, none is lost,
  and every latency is at most 120 cycles.
* After every round the active banks of all instances hold the same
  version.
* The shadow bank of every accepting instance is writable again (the probe
  of section 3.6) within 120 cycles of the strobe, and the AND of
  ``o_commit_done`` is high again within 120 cycles.
* At the end, the counters, IRQ_STATUS and commit registers of every
  instance are compared as in every other test. Each instance offering line
  rate must offer at least 99.5% of it, with the beats held for the
  four-start rounds taken out.

The targets are listed in the following table.

=====================  =========  ======  ========  ===============================
Target                 Instances  Rounds  In CI     Traffic
=====================  =========  ======  ========  ===============================
top-multi2_commit      2          120     Yes       64 and 65 bytes at line rate
top-multi8_commit      8          500     No        The eight profiles of the table
                                                    above
=====================  =========  ======  ========  ===============================

The figures of the last runs are listed in the following table. Each is a
METRIC line of its target.

=================  ======  =======  =========  ====  =======  ========  ========  ==========
Target             Rounds  Strobes  Results    Lost  Latency  Writable  AND done  Seq checks
=================  ======  =======  =========  ====  =======  ========  ========  ==========
top-multi2_commit  120     149      516,045    0     105-106  104       107       260
top-multi8_commit  500     627      6,022,341  0     105-109  104       107       4,408
=================  ======  =======  =========  ====  =======  ========  ========  ==========

Writable is the longest time from a strobe to an accepted probe of any
instance, and AND done the longest time from a strobe to the rise of the AND
of ``o_commit_done``, both in cycles. Seq checks counts the results at
COMMIT_SEQ that were checked. In ``top-multi2_commit`` the 120 rounds were
79 commit rounds (9 with a REVERT and 4 with a refused COMMIT during the
drain), 14 revert rounds, 15 mixed rounds (4 NOT_ARMED, 5 CHECK_FAILED and 6
CRC_MISMATCH, recovered 6 times by revert and 9 times by recommit) and 12
four-start rounds. Both instances offered line rate (1.8599 and 1.8380 starts
per beat, for 1.8601 and 1.8382), and 72% of the parsed results would differ
with the other bank. The run took 317 s on a loaded machine.

``top-multi8_commit`` ran all 500 rounds in 85 min on one core of a loaded
machine and passed. The rounds were 321 commit rounds (42 with a REVERT and
14 with a refused COMMIT during the drain), 59 revert rounds, 70 mixed rounds
(each with one NOT_ARMED, one CHECK_FAILED and one CRC_MISMATCH instance,
recovered 32 times by revert and 38 times by recommit) and 50 four-start
rounds, with 627 strobes. It delivered 6,022,341 results, none lost, and
checked 4,408 results at COMMIT_SEQ and the version of all instances after
every round. The latencies above 106 cycles are those of instances 5 and
7, whose idle segments add a cycle each where they fall inside a window. The
four instances offering line rate offered 1.8599 and 1.8380 starts per beat,
for 1.8601 and 1.8382. A run before the first commit was probed failed on that
testbench fault, as an instance that refused in round 0 measured its
writable time from its last accepted strobe.

The builds of both targets were measured with ``/usr/bin/time`` under the
make targets of the binaries, with two compile jobs on a machine shared with
other runs. The two-instance build took 10 min 54 s and the eight-instance
build 7 min 4 s, so the number of instances does not set the build time,
which the load of the machine did. The largest process of either build was
the Verilator run of the nwl_top block, at 1.53 GB. Its verilation took
about 70 s and the C++ compile of both parts the rest.

A testbench fault that delays ``i_commit`` by one cycle on its way to
instance 1, planted in a copy of ``tb_multi.sv``, failed a 10-round run of
the two-instance testbench with 88 errors. The first came in the first
commit, at cycle 9,306: ``o_commit_done`` of instance 1 still high in the
cycle after the strobe, and COMMIT_STATUS not yet showing it. Later rounds
showed results of instance 1 with the old epoch and the wrong version bytes.

3.10 Window FIFO Drops
----------------------

The tests of this section predict every window FIFO drop. The receive
reference queues the completed windows of a beat oldest first and issues two
a cycle, as in section 3.4. A window is dropped when the windows still
waiting after the reads of its beat fill the FIFO (Interface Specification,
sections 3.3 and 3.4), because a read leaves room for a write in the same
cycle (Design Description, section 3.1). When a beat completes more windows
than the FIFO has room for, the reference writes the older windows and drops
the younger, as the Interface Specification gives in sections 3.4 and 7. A
copy of the reference that keeps the younger windows failed
``top-wdrop_lanes`` at its first drop, so the test tells the two apart.
Two windows leave every cycle, so at least two windows of a beat are always
kept, and a full FIFO drops only the third and fourth window of a beat. A window that starts in segment 0 is never dropped, because at most one
window (one pending from the beat before, or one cut by the start) completes
ahead of it in its beat.

A window predicted to be dropped must not arrive, and every other window
must arrive with the result of the model for the bank of its epoch, in
sequence order and with the gap rule. The fixed part of the latency (section
3.4) must be the same for every result of a test with ready held high. Each
round ends with eight contract frames and ready high, after which
CNT_WIN_DROP, CNT_RES_DROP, CNT_STARTS, CNT_START_DROP, CNT_RX_BREAK,
CNT_ORPHAN and CNT_RESULTS must equal the reference, INFLIGHT must read zero,
and IRQ_STATUS must hold WIN_DROP, RES_DROP and RX_BREAK exactly when such
events came since the last clear, which the round then makes. The closing
checks of section 3.8 follow, with the interrupt bits of the last round.

Under traffic the tests read INFLIGHT, CNT_WIN_DROP and CNT_STARTS at random
and compare each read with bounds taken at its setup phase cycle. The bounds
use the receive timing of the Design Description, section 4.2: with nothing
ahead of it, a window is read from the window FIFO four cycles after the beat
that completes it, and dispatch takes one more cycle, so a kept packet leaves
the last step 101 cycles after its completion beat plus its queue wait. A
kept packet must be counted in the bank of its epoch from STAMP_LAG cycles
after its start beat (Interface Specification, section 5.2) until two cycles
before it leaves the last step, and must no longer be counted from two
cycles after that or once its own result or a later one has been seen. A
dropped packet may be counted from its start beat until STAMP_LAG cycles
after the beat that completed its window. The Interface Specification,
section 5.7, places the event of a start in the cycle after its beat and
counts an event within four cycles of its own. A window is dropped on its
way into the FIFO, within the four receive cycles. A read
of CNT_STARTS must therefore include every start of the beats up to five
cycles before its setup phase, and a read of CNT_WIN_DROP every drop of the
beats up to eight cycles before it. Neither may include an event of a beat
after the setup phase. The margin of two cycles around the exit and the
bound of STAMP_LAG cycles on a dropped packet are the testbench's own,
because the specification gives no time for the in-flight count to follow
an exit or a drop. Since the drops are predicted, the commit reference
judges every rise of ``o_commit_done`` in the cycle it happens, against the
completion beat plus the queue wait plus twelve steps of eight cycles of the
last kept packet of the old epoch, rather than after the run as in section
3.6.

The reads also give figures that are not checked. For each counter a test
reports the fewest cycles from a beat to the setup phase of a read that
included its events, and one more than the most for a read that did not, so
that equal figures give the lag exactly. ``top-wdrop_lanes`` and
``top-wdrop_bp`` try every set of three INFLIGHT lags, from the start beat to
the count (0 to 8 cycles), from the beat of a drop to the removal (0 to 8)
and from the exit of the last step to the removal (-2 to 2), and report the
range of each over the sets with which the count of both banks equals every
read. ``top-wdrop_lanes`` reads INFLIGHT also while a burst leaves the last
step, for 120 cycles after the reads under the burst.

A burst starts from an empty FIFO with 16 beats of four two-segment frames,
which fill it, followed by 8 to 30 mixed beats. A mixed beat holds 0 to 4
starts (60% of them four) in random segments behind the packet carried from
the beat before. Its last frame runs into the next beat in 25% of the beats,
with its window when it starts in segment 5 or later, and in 8% it is left
open, with one to three segments, until a start in the next beat cuts it.
A pending or cut window with four new windows makes a surplus window, so
start drops and RX_BREAK occur beside the FIFO drops. The tests are listed
in the following table.

====================  ==========================================================
Target                Scenario
====================  ==========================================================
top-wdrop_lanes       40 bursts with ready high. Dropped windows must have
                      started in every segment from 1 to 7 and have been the
                      third and the fourth of their beat, and some beat of two
                      windows must meet a full FIFO and keep both
top-wdrop_bp          40 bursts under long ready stalls (low for 100 to 900
                      cycles) or random ready (20% to 80% high). A result drop
                      is judged as in ``top-random_prog_bp``, with the window's
                      own waits added to the span, because beyond the contract
                      a window waits longer than the latency limit allows. Some
                      gap must cover both a window FIFO drop and a result FIFO
                      drop
top-wdrop_commit      48 rounds on the programs of ``top-win_overflow_commit``
                      (section 3.6), each with a strobe by ``i_commit`` in a
                      planned drop beat, the first or the last of its burst, the
                      beat before one whose pending window of the old epoch
                      completes among drops of the new epoch, or anywhere from
                      three beats before the burst to 16 beats after it. In 35%
                      of the rounds a second strobe follows within 12 to 60
                      cycles, often on a drop beat, a REVERT that the drain
                      accepts or a COMMIT that it refuses with BANK_IN_USE
top-wdrop_long        150 rounds, each with ready high, random or stalled:
                      contract traffic of 64 to 600 bytes (30%), a burst (30%)
                      or a burst with strobes as in ``top-wdrop_commit`` (40%),
                      with the checks of every round after each tenth
====================  ==========================================================

The four targets passed on the RTL of commit a7d5caa and on the RTL of
commit 5d6873e, which registers the drop report of the window FIFO (Design
Description, section 3.1, of that commit), with the testbench of this
section. Every METRIC line was the same on both. The figures are listed in
the following table. The drops by start segment are for segments 1 to 7,
and the reads are those of INFLIGHT and of the counter pair.

==================  =====  =====  ===========================  ==========  ============
Target              Drops  Lost   Drops by start segment       Lanes 2, 3  Reads
==================  =====  =====  ===========================  ==========  ============
top-wdrop_lanes     902    990    1, 36, 83, 202, 196, 239,    511, 391    1,580, 199
                                  145
top-wdrop_bp        1,021  1,686  7, 45, 77, 234, 220, 265,    602, 419    218, 189
                                  173
top-wdrop_commit    1,203  1,293  8, 48, 115, 282, 236, 320,   691, 512    1,787, 720
                                  194
top-wdrop_long      2,430  5,416  6, 100, 247, 545, 520, 639,  1,392,      3,195, 1,860
                                  373                          1,038
==================  =====  =====  ===========================  ==========  ============

The fixed part of the latency was 105 cycles for every result of
``top-wdrop_lanes`` and ``top-wdrop_commit``, and the longest queue wait 15
cycles, so a window had at most 31 windows ahead of it and the longest
latency was 121 cycles. ``top-wdrop_bp`` lost 573 results at the result
FIFO and had 30 gaps that covered drops at both FIFOs. ``top-wdrop_commit``
ended with CNT_COMMIT at 24 (the commit before the traffic included),
CNT_REVERT at 42, of them 17 during a drain, and CNT_REFUSED at 5, all
COMMITs refused with BANK_IN_USE during a drain. Of its strobes, 33 fell in
a beat with drops and 23 in the beat before one, and its drains took 9 to
118 cycles. ``top-wdrop_long`` ended with 25 COMMITs, 52 REVERTs and 9
refusals, and 43 of its strobes fell in a beat with drops.

In every test both counters showed a lag of exactly five cycles: a read set
up five cycles after a beat included its starts and drops, and some read set
up four cycles after a beat did not. The only INFLIGHT lag from the start
beat that fit every read was four cycles. Drop lags of 0 to 4 cycles fit, so
a packet dropped in its start beat was never seen in the count, and 5 to 8
did not. In ``top-wdrop_lanes`` the only exit lag that fit was one cycle,
so a packet was still counted in the first cycle after it left the last
step and no longer in the second. ``top-wdrop_bp`` read too few times near
an exit to tell. On the RTL of commit a7d5caa the four runs took 10.7, 14.9,
28.5 and 39.5 s of CPU time, and on that of commit 5d6873e 10.2, 14.9, 25.0
and 32.8 s, two at a time on a loaded machine, each with a peak resident
size of 29 to 30 MB.
The same commands with seeds 411 and 412 (``top-wdrop_lanes`` and
``top-wdrop_bp``) and 413 and 414 (``top-wdrop_commit`` and
``top-wdrop_long``) passed on both RTL versions with equal METRIC lines and
the same lags. On the coverage model the four runs of ``make coverage``
passed in 113 s of CPU time together. The whole report of ``make coverage``
was not run with them.

4. Formal Proofs
================

4.1 Proofs and Properties
-------------------------

Sixteen proofs are run with SymbiYosys (``make formal``, or ``make formal-NAME``
for one), three at a time and the longest first. They read the sources with
Yosys read_slang and run smtbmc with Bitwuzla. Every proof uses k-induction, so it holds for every reachable state,
and the FIFOs are proved at their full sizes. All sixteen proofs are decided,
and ``make formal`` fails when any one of them fails. Each proof of a FIFO or of
dispatch follows one entry, chosen freely by its number in arrival order, from
its write to the output. A cover run from reset shows that the checked
situations are reached. An undecided or timed-out task fails the proof. The
proofs are listed in the following table.

============  ==============================  ============================================================  =====  =====
Proof         Blocks                          Properties                                                    Depth  Cover
============  ==============================  ============================================================  =====  =====
wfifo         nwl_wfifo                       Order, no duplicate, every kept entry read, exact drop count  2      20
                                              per bank in the cycle after the write, gap carry, occupancy
                                              0 to 32
out           nwl_out                         Order, no duplicate, drops only without room and youngest     3      10
                                              first, gap carry, lane rules, hold under backpressure, no
                                              drop with ready held high, lane order and numbering of the
                                              pair shown in the first reset cycle, all with the sequence
                                              number and every other input field free
disp          nwl_disp                        Packet n to engine n mod 2, one cycle later, exactly once     2      6
cfg           nwl_cfg, nwl_commit             INFLIGHT equals packets counted in less those dropped or      2      6
                                              exited, no underflow, a CMD accepted only for a bank that is
                                              not active and has nothing in flight and with no strobe
                                              accepted in its cycle, the epoch steps only on an accepted
                                              strobe, ``o_commit_done`` high exactly while the shadow bank
                                              is out of use
contract      nwl_rx                          No window FIFO drop and occupancy below 32 under the start    2      16
                                              rate, with nwl_wfifo at line rate
stamp         nwl_rx                          Numbering rule on every window written to the window FIFO,    2      10
                                              on the pending window and on the next start, epoch of the
                                              start beat on every window written
chain         nwl_disp, nwl_stage             Contexts leave the twelve steps in dispatch order and in the  2      104
                                              merge order of nwl_out, none lost or repeated, seq, epoch,
                                              gap and port kept, port start read and the microcode and
                                              transition bank selects in the bank of the packet's epoch
chain_reset   nwl_disp, two stages            The chain properties over two steps with reset free in every  2      24
                                              cycle, checked in every cycle but the power-up one, reset
                                              cycles included
lag           nwl_rx, nwl_commit              A start is counted in its bank within STAMP_LAG of the last    2      8
                                              active cycle of the bank, lag at most STAMP_LAG, bank use as
                                              nwl_commit defines it
front         nwl_rx, nwl_wfifo, nwl_commit   INFLIGHT of each bank equals its packets from the capture     2      16
                                              register to the window FIFO read lanes plus the count past
                                              them, every drop included, starts not yet counted within
                                              the stamp lag, a bank out of use holds no packet, no
                                              underflow
back          nwl_disp, nwl_stage             The count past the window FIFO equals the contexts of the     2      104
                                              bank in dispatch and the twelve steps, covers every exit and
                                              stays within 194
back_reset    nwl_disp, two stages            The back properties over two steps with reset free in every   2      24
                                              cycle, checked in every cycle but the power-up one, reset
                                              cycles included
back_reset12  nwl_disp, nwl_stage             The back properties over the twelve steps with reset free in  2      104
                                              every cycle, checked in every cycle but the power-up one,
                                              reset cycles included
access        nwl_cfg, nwl_commit,            Every table write, CMD read and check read reaches a bank     2      16
              nwl_check, nwl_stage            that is neither active nor in use, and a transfer set up in
                                              reset starts no access and completes at once with PSLVERR
join          None, the link statements of    Order, numbering rule with the saturated gap and no number    3      20
              stamp, wfifo, chain, back and   taken twice before it wraps at the result port, from the
              out                             window FIFO write lanes through both drop points and the
                                              merge of the engines
secded        nwl_secded_enc,                 For a free data word and free error positions, the clean      1      1
              nwl_secded_dec                  word decodes unchanged, every single error in a data or code
                                              bit is corrected to the data with the corrected flag alone,
                                              and every double error is flagged uncorrectable without the
                                              corrected flag and with the stored data bits unchanged
============  ==============================  ============================================================  =====  =====

The secded proof is combinational and uses immediate assertions, with the
positions 72 to 127 standing for no error. A copy of the decoder that never
flags a code bit error fails it. The chain, back and access proofs cut the
SECDED encoders and decoders like the RAMs, so the word, its error flags and
its events are free there, and the cfg proof ties ``i_tbl_ecc`` of
``nwl_cfg`` to zero. The window FIFO proof leaves window bits 1023 to 8 out of its compares. The
result FIFO drop path is not reached by the cover run, because filling 64
entries takes about 35 cycles. The cfg proof takes the in-flight events as
free inputs, and the front and back proofs supply them from the real units.
The wfifo, out, disp, cfg, contract, stamp, lag and access harnesses also
run as SVA in Verilator (``make formal-sim``). The chain, front, back and join
harnesses carry SVA versions of their checks as well, but no simulation runs
them. The back harness verilates to 179 MB of C++, and stubs would trip the
assertions of ``nwl_step``.

The simulation consists of two testbenches, ``tb_fv_nwl`` with the wfifo, out,
disp, cfg and access harnesses and ``tb_fv_nwl_rx`` with the stamp, contract
and lag harnesses. Both draw their random inputs from one seed
(``FORMAL_SIM_SEED``, 1 by default), so a run repeats exactly. Every input
keeps the assumptions of the formal branch of its harness, and the SVA
assumptions are checked as assertions.

``tb_fv_nwl`` runs for 40,000 cycles and resets its harnesses again at cycle
25,000. The window FIFO and result merge inputs pass through phases of load,
backpressure and quiet. The cfg and access harnesses each receive random APB
transfers from their own host and, now and then, a table replacement as
software would run it. The replacement waits for the shadow bank to drain,
clears the staging words and the port table, runs the check, copies the check
CRC to COMMIT_CRC and arms a commit, which is then strobed by COMMIT_CTRL or by
``i_commit``. One replacement in four arms a revert at once instead. The cfg
harness reads zero from the tables, so a cleared port table passes the check.
The access harness holds its stage at step 11, and its replacement also
clears the 16 microcode and 32 transition entries of that step in the
shadow bank. Half of its random CMD writes name the shadow bank and step 11.
The in-flight inputs keep the rules that the cfg and access proofs assume:

- a bank counts starts in only while its stamp lag is at least STAMP_LAG - 2,
  as ``nwl_rx`` does,
- no count falls below zero or exceeds its INFLIGHT field,
- an exit or a drop names a bank that holds the packet.

``tb_fv_nwl_rx`` runs for 100,000 cycles and resets its harnesses for one to
three cycles at random intervals of 600 to 2,500 cycles. Each harness has its
own segment bus. The contract bus keeps the two rate rules at their edge, in
blocks of 64-byte frames at four starts a beat until the deficit reaches 16,
and in blocks of frames up to 224 bytes with idle segments. The stamp and lag
buses add blocks that break the traffic contract with up to eight starts a
beat, starts inside open packets, orphan segments and packets of one to twelve
segments, and now and then a quiet of 300 to 600 beats. The stamp epoch
changes in half of the cycles, and the stamp harness follows one sequence
number, drawn from the seed between 0 and 200. The commit inputs of the lag
harness stand in for ``nwl_cfg``. Check results and CRCs take two values so
that strobes are often accepted, and a table write names only a bank out of
use and is never issued with a strobe, because ``nwl_commit`` asserts both.
Each window read from the window FIFO leaves by a random exit at least four
cycles later, and the exits keep up with the reads, so every count drains
within the 256 quiet cycles that ``nwl_commit`` asserts.

A run fails on any assertion and when a count in the following table stays
below its floor. The figures are those of the default seed.

=========================================================  =====  =======
Count                                                      Floor  Seed 1
=========================================================  =====  =======
Window FIFO drops (wfifo)                                  1      19,481
Result pair drops (out)                                    1      3,335
Accepted strobes (cfg)                                     1      24
Accepted strobes (access)                                  1      11
Microcode writes that reach step 11 (access)               1      248
Cycles with a transition entry access (access)             1      915
Port table writes (access)                                 1      125
Port table reads by the check (access)                     1      112
Windows written (stamp)                                    1      118,359
Cycles with a pending window (stamp)                       1      15,258
Writes of the followed number (stamp)                      1      62
Of those, with an epoch unlike the current beat's (stamp)  1      37
Largest deficit (contract)                                 16     16
Largest window FIFO occupancy (contract)                   16     18
Accepted strobes (lag)                                     1      386
Beats stamped with the inactive bank (lag)                 1      236
Cycles with starts counted into the inactive bank (lag)    1      617
Cycles with the drain check of ``nwl_commit`` armed (lag)  1      12,228
=========================================================  =====  =======

Two faults planted in a copy of ``nwl_rx`` outside the repository make
``tb_fv_nwl_rx`` fail with the default seed. A stamp that takes the epoch of
the cycle after the start beat fails ``a_track_epoch`` of the stamp harness and
the in-flight count assertions of ``nwl_commit`` in the lag harness. A lost
decrement of a surplus window fails only the drain assertion of ``nwl_commit``,
because the lag harness does not check the counts.

Two runs of ``make formal-sim`` from a clean build folder took 187 s and
194 s, of which the two simulations took about 13 s. The two testbenches are
verilated side by side and compiled by one make with two jobs, and the
constructor code is compiled without optimization. ``make ci`` runs it as
a phase of its own, beside ``make formal``.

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
harness also runs in ``make formal-sim`` (see above).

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
``unit-rx_contract`` fills the window FIFO to 18 entries. At the top level,
``top-contract_burst`` holds a backlog of 16 windows by the testbench's
account (section 3.4), the largest deficit that the rate rules allow.

4.2 Order, Duplicates and Epochs of the Whole Block
---------------------------------------------------

Results leave in sequence order, no sequence number is delivered twice, and
every packet is parsed with the tables of one epoch. No single proof covers
the block from the segment bus to the result port, because the twelve steps,
the two FIFOs and the table RAMs are far beyond the size that k-induction
handles. Each property is instead proved link by link, and the links meet at
the following interfaces with the same statement on both sides, except for the
assumptions listed at the end of this section.

=============================  =================================================================
Interface                      Statement shared by the two proofs
=============================  =================================================================
Window FIFO write lanes        stamp proves that every window written follows the one before
                               it by one plus its gap, from -1 after reset, and carries the
                               epoch of its start beat. wfifo proves that the entries kept
                               are read in write order with the gap of the dropped entries
                               carried, saturating at 65535.
Window FIFO read lanes         chain takes the windows in read order, lane 1 only with lane 0,
                               as wfifo proves them.
Exit of the last step          chain proves that the contexts leave in the merge order of
                               nwl_out, lane 1 only with lane 0, each number once and in
                               order. out numbers the contexts in that order, assumes only
                               that lane 1 comes with lane 0, leaves every field free and
                               proves order, gap carry and the handshake up to the result
                               port.
Dispatch input                 front and back count the windows read from the window FIFO
                               per bank, less the exits of the last step, in the same way.
                               back proves that this count equals the contexts in dispatch
                               and the steps, that it covers every exit and that it stays
                               within the 194 contexts of twelve steps. front assumes all
                               three.
In-flight counts               lag proves that an increment of a bank is made only within
                               STAMP_LAG of its last active cycle, and front that no count
                               underflows. access assumes both.
=============================  =================================================================

The sequence number is data to nwl_disp, nwl_stage and nwl_out, and chain
and out both take it as a free value, as they take every other field of a
context. chain numbers the windows by arrival and the exits in the merge order
of nwl_out. It records the seq, epoch, gap and port of the tracked window at
dispatch and checks that the exit with the same number carries exactly these
values. out numbers the results in the order they are kept and in the order
they are taken at the output, records the fields of the tracked result when it
is kept and checks that the result shown at the same position carries exactly
those fields. A packet that is lost, repeated or reordered therefore shows as
a wrong value at the tracked position.

The out induction closes at depth 3 and took 229 s and 281 s in two runs on
the shared machine (``make formal-out``). Four faults planted in copies of
nwl_out each fail it: the sequence numbers of the two output lanes swapped, a
FIFO entry left unwritten after the write pointer wraps, so that the entry of
the lap before is shown again, the older of two results dropped when there is
room for one, and an arrival count of nwl_out written in place of the input
number. Each fails the induction at full size. With the helper assertions left
out, a bounded run fails a check at the output within 13 steps for each of
them, and the bounded runs of the wrap and drop faults cut the FIFO to eight
entries, where the unchanged harness also passes k-induction. Three faults
planted in copies of nwl_disp and nwl_step fail a bounded chain run over two
steps at an exit check within 19 steps, with the helper assertions left out:
dispatch swapping the numbers of its two lanes, dispatch sending lane 0 to
both engines and losing lane 1, and step 0 passing on the number of the
context behind it.

The links are joined by the join proof (``make formal-join``), which checks
the composition of the link statements and not the RTL itself. It reads no
RTL. Each link is a free process, constrained only by the statement that its
proof asserts at its output, and the processes are chained from the window
FIFO write lanes to the result port. The statements taken are listed in the
following table.

=====  ======================================================================
Link   Statement taken by join
=====  ======================================================================
stamp  The write lanes fill from lane 0, and every window written follows the
       one before it by one plus its gap modulo 2^32, from -1 after reset.
       The gap of a written window can take any 16-bit value.
wfifo  The windows kept are the oldest lanes that the occupancy of the proof
       allows (32 entries, two read a cycle). The read lanes show them in
       order, each with one plus the gap of every window dropped before it
       added to its gap, saturating at 65535.
chain  The exits come in the merge order of nwl_out, lane 1 only with lane 0
       and never before the dispatch of the packet, and the nth exit carries
       the number and gap of the nth window dispatched.
back   At most 194 contexts of each bank are between dispatch and the exit.
out    Results are dropped youngest first with the same gap carry as the
       window FIFO, at most 68 results are kept and not yet taken, the lanes
       are in order and the nth result shown is the nth result kept.
=====  ======================================================================

The room rule of the result FIFO drops and the hold of the output under
backpressure are left out, which only widens the checked behaviour. At the
result port join asserts three properties for any two results taken while
reset is high or in the first reset cycle, the second later than the first.
The distance between them counts the sequence numbers from one to the other,
lost numbers included, and is at least one. Below 2^32 the second result
carries the number of the first plus the distance, modulo 2^32. The two
results carry the same number only when the distance is at least 2^32, so no
number is taken twice before it wraps. When no result lies between them, the
distance is exactly one plus the gap of the second, or at least 65536 when
that gap is 65535. The distance is kept by the harness and not by the design.
It starts from one plus the gap of each window written, is summed over the
entries dropped at both FIFOs and saturates at 2^32. On the way join asserts
the same rule between consecutive windows kept at the window FIFO, on its read
lanes and at the result FIFO input, and that the merge turns of chain and out
agree.

Each check follows a freely chosen pair of entries through the links, as the
link proofs follow one entry. The gap carry of the result FIFO adds up the gap
of every entry it drops, so it needs the rule at its input for every entry,
while the links before it give the rule only for the pair followed. The rule
at the result FIFO input is therefore asserted for a chosen pair of windows
and assumed for every entry until such a pair is chosen, and the checks at the
result port are made only while no pair of windows has been chosen. A first
entry that breaks the rule is still found, by the pair that ends with it,
because every entry before it keeps the rule. At the result FIFO input the
distance of an entry is a free value that the rule allows.

Join is proved by k-induction at depth 3 (``make formal-join``). Its cover run
reaches, within 18 steps, a window kept after receive drops, a window FIFO
drop with a carried and with a saturated gap, the window pair at the result
FIFO input, results from both engines with room for one, a result taken with a
carried and with a saturated gap, a number taken again after it has wrapped,
and the second result of a pair taken in the first reset cycle (step 6). Six
faults planted in copies of the harness were each caught by a bounded run
within eight steps: a window FIFO carry without the dropped window itself, a
kept window without its carry, a result FIFO carry that wraps, a carry kept
after a kept result, a merge turn that differs from that of chain, and swapped
result lanes. The two window FIFO faults were run with the FIFO cut to four
entries, where the unchanged harness also passes k-induction.

The single epoch follows from three links. The window carries the epoch of
its start beat (stamp, wfifo), the context keeps it up to the last step, and
every port start, microcode and transition read uses its bank (chain). A bank
that is out of use holds no packet anywhere from the input register of
nwl_rx to the output of the last step (front, back), and every table write,
CMD read and check read reaches only a bank out of use (access). A result
waiting in the result FIFO or on the output is no longer counted and reads no
table.

The proofs are reduced as follows.

* chain and back run dispatch and all twelve stages, strapped to the step
  numbers 0 to 11 as in nwl_top, so the context pipeline has its full 97
  positions per engine and its delay of 96 cycles. Both harnesses form their
  sums from the exit towards dispatch, starting from the count of exits, and
  read a stamp only where its context is valid. The sums of one cycle then
  repeat those of the cycle before one position further on, and the
  induction closes at depth 2. The tracked packet of chain also carries its
  age in cycles and its engine, which place it in the pipeline. Helper
  assertions, proved with the rest, show that it is valid there with the
  values recorded at dispatch, that the exits so far and the contexts
  ahead of it add up to its arrival number and that its number cannot arrive
  again while it is in flight. front takes the count past the window FIFO up to
  the 194 contexts of twelve steps, so the count range of the full block
  (at most 233 packets per bank in a 9-bit count) is covered there.
* chain and back apply reset in the first cycle only. A later reset returns
  every control register of dispatch, the steps and the harness to its
  reset value and leaves only data registers, which are free in the first
  cycle as well, so it reaches no state that the proof does not cover. The
  first cycle is marked by the Yosys initial-state cell, which is low in
  every state of the induction, so the induction step has no reset case.
  back_reset12 proves back over all twelve steps with reset free in every
  cycle, so only chain rests on this argument, which is not checked by a
  tool for twelve steps.
* chain_reset and back_reset run the same harnesses with two steps
  (parameters CHAIN_STEPS = 2 and RESET_ONCE = 0, the tasks prove_reset and
  cover_reset of chain.sby and back.sby). back_reset12 runs back with all
  twelve steps and RESET_ONCE = 0 (tasks prove_reset12 and cover_reset12 of
  back.sby) and needs no helper assertion. Reset is then asserted in the
  first cycle and free in every later one, and the induction closes at depth
  2 with reset cases in its step. The cover runs reach exits shown in the
  first cycle of a later reset and, after a reset that cuts off contexts in
  flight, a tracked packet at the exit (chain) and exits of both banks
  (back). The two-step runs reach both at step 21, and back_reset12 at steps
  99 and 101. A planted bug in a copy of nwl_step that masks the output
  valid with the reset input fails the induction of chain_reset, and a
  bounded run finds it at step 11. The same bug in step 7 alone fails the
  induction of back_reset12, and bounded runs find it at step 67 and at no
  earlier step. The tasks with a single reset cannot show either, because
  their only reset cycle is the first cycle of the proof. The twelve-step
  chain induction with reset free in every cycle (task prove_reset12 of
  chain.sby) was stopped undecided after 20 minutes with the harness that
  takes arrival numbers, and after 22 minutes of induction with the harness
  that takes free numbers, so it is not part of ``make formal``. Run alone
  with the other checks assumed, in the first of these, its check that every
  context in flight carries the next number in turn was still undecided
  after 6 minutes, and each other group of chain checks closed within 3
  minutes.
* In the twelve-step and the two-step tasks alike, chain assumes its read
  lanes only while reset is high, because dispatch discards the windows of a
  reset cycle. The checks of chain and back read registers and the held
  tracked number, so they are asserted in every cycle except the first cycle
  of the proof, reset cycles included. The exception is the chain check that
  the tracked number does not arrive again while it is in flight, which reads
  the input lanes and is made only while reset is high.
* chain checks the microcode bank select at the step input whenever the
  tracked packet is there, whether or not the step reads. This is stronger
  than a check of the reads alone, and it keeps the context state and the
  step datapath out of the proof.
* The step datapath (nwl_loc, nwl_ext, nwl_key, nwl_alu), the microcode RAMs
  and the transition tables are cut, so their outputs are free. Every table
  content and every exception is then possible, which only widens the checked
  behaviour. The port start table is a free input of chain and back. Unused
  slices of wide registers are removed before the proof (Yosys splitcells).
* front takes the strobes, arming, CMD writes and check results of
  nwl_commit as free inputs, a superset of what nwl_cfg drives. access leaves
  traffic out of its stage and takes the step number as a free constant, so
  the one stage stands for each of the twelve. It cuts the check CRC and
  assumes APB requester rules (an access phase follows its setup phase and
  holds until PREADY).
* stamp cuts the window FIFO at its write lanes, and the segment bus is free
  in stamp and front. No traffic contract is assumed.

The induction of chain and back, and of their reset variants, restarts the
solver for each query (smtbmc option ``--noincr``). Run incrementally,
Bitwuzla does not match the checks of one cycle with those of the cycle
before, and the chain induction was still undecided after 20 minutes, where it
takes 25 s with restarts. The run times in the following table were measured
on the 8-core machine while other jobs shared it. Of each twelve-step task, 2
to 3 minutes are Yosys reading and preparing the twelve stages. Three bugs
planted in copies of nwl_step were run with sby against the current chain
harness, outside ``make``. Each fails the induction at depth 2. A copy whose
step 5 inverts the bank of the context, a step that the two-step runs do not
contain, fails the chain induction in ``f_track_stamps`` and
``f_track_reads`` (170 s), and a bounded run from reset fails the same two
checks at step 51 (1063 s). It also failed the back induction in an earlier
run, which was not repeated. A copy whose step 9 drops some contexts at its
exit fails the chain induction in ``f_chain_count`` (440 s). Its bounded run
was stopped at the 35-minute limit with no failure up to step 60, while a
context first reaches the exit of step 9 at about step 83, so this bug has no
bounded result. A copy that masks the step output valid with the reset input fails the
chain_reset induction in ``f_chain_count`` and ``f_track_order`` (24 s), and a
bounded run fails these checks, ``f_chain_pair`` and ``f_chain_turn`` at step
11 (41 s). With the helper assertions left out, the bounded run of this bug
passes to depth 24. The exit checks alone cannot show it, since the numbering
restarts after a reset and no later exit takes the number of a context masked
in the reset cycle.

============================  ==========  ==========
Target                        Prove task  Cover task
============================  ==========  ==========
``make formal-chain``         258 s       150 s
``make formal-back``          191 s       196 s
``make formal-chain_reset``   90 s        28 s
``make formal-back_reset``    29 s        36 s
``make formal-back_reset12``  156 s       142 s
============================  ==========  ==========

The front proof closes by k-induction at depth 2. ``make formal-front`` took
239 s for its prove task and 137 s for its cover task on the shared machine,
and about 95 s of each is Yosys reading and preparing the design. The cover
run reaches windows of both banks in the window FIFO at step 7 and, at step 12
of 16, a drained bank out of use next to a loaded one (``c_drain``), which
takes a commit and a stamp lag of 8 cycles. The exact count from nwl_rx to the
dispatch input, the empty bank out of use that rests on it, and the absence of
underflow that access assumes are thereby proved, under the bounds of back
listed at the end of this section. The stamp lag that access also assumes is
proved by lag.

The harness splits the count of each bank at the decode, at the write lanes
and the read port of the window FIFO and at the dispatch input, and proves
each part equal to the registers it stands for, which keeps the induction step
local. The window FIFO part is a harness counter, tied to the RAM contents by
a tag per slot that holds the number of bank 1 entries from that slot to the
newest one. The tag of every valid slot equals its own bank bit plus the tag
of the next slot, or zero past the newest, and the tag at the read pointer
equals the counter. Summing the chain from the read pointer shows that the
counter equals the number of bank 1 entries in the RAM. A check that compares
the two directly (k-induction, outside ``make formal``) was stopped undecided
after 25 minutes, and a check of the sum alone over free tags, pointers and
bank bits, with no state, after about 5 minutes each with Bitwuzla and with
ABC pdr, so this last sum is argued and not checked by a tool. The
sums are formed in 9 bits, as INFLIGHT is. The range checks proved with them
(INFLIGHT at most 239, the FIFO share of a bank at most the occupancy) and the
bound of 194 taken from back keep every sum below 512, so no sum wraps. The
proof script maps the window FIFO RAMs to flops and then removes every window
bit except bit 0 of the epoch, because Yosys keeps a memory cell at its full
width.

Bugs planted in copies of nwl_rx and nwl_wfifo were run against the harness
by bounded runs from reset, once with every check and once without the helper
checks, that is with only the count, underflow, lag and bank use checks. The
first check to fail in each run is given in the following table.

==================================================  ========================  ======================
Planted bug                                         Every check               Without helper checks
==================================================  ========================  ======================
nwl_rx without the surplus decrement                f_decode_ledger, step 4   f_exact, step 5
nwl_wfifo writing the window of lane 0 on every     f_tag_chain, step 7       f_no_underflow, step 9
lane
nwl_wfifo counting every drop in bank 0, with the   f_write_ledger, step 6    f_exact, step 7
window FIFO cut to four entries
==================================================  ========================  ======================

A window FIFO drop is first possible at step 18 at the full size. Bounded runs
of the last bug at that size were stopped undecided, after 34 minutes on step
17 and 40 minutes on step 18, but the k-induction of the full-size proof with
that bug fails at f_write_ledger of both banks. With the window FIFO cut to
four entries the unchanged harness passes k-induction.

Left out are the prog_ok stamp, the port start entry contents and the result
FIFO drops (covered by out). A single in-flight proof over nwl_rx to the
last step was stopped undecided after 19 minutes, so it is not part of
``make formal``.

Every proof starts in a reset cycle whose registers hold any value, which
stands for the state at power-up that the design does not define. A unit
discards the windows, contexts and counts that reach it in reset, so wfifo, out,
access and chain assume their lane and count inputs only while reset is high,
where stamp, lag and front assert them. An output driven from a register still
shows the state before reset in the first reset cycle, so stamp and lag assert
all their properties, and wfifo the valid lanes, the tracked entry on its
read lanes and the registered drop counts, in every cycle except the first
cycle of the proof, reset cycles included. chain and back do the same for every check on registers, with reset
free in every cycle only in chain_reset and back_reset.

The result port is where this matters, because the pair shown in the first
reset cycle is transferred if ``i_res_ready`` is high (Interface
Specification, section 2.2). out asserts in that cycle that lane 1 is valid
only with lane 0, that no more results are shown than were kept and not yet
taken, and that the nth result shown on either lane is the nth result kept.
join assumes these statements in that cycle too and checks the result port
there. The cover runs of ``make formal-out`` and ``make formal-join`` both
reach a pair taken in the first reset cycle at step 6.

The assumptions that the link proofs make at their interfaces were compared
with the assertions of the proofs next to them. The following are not asserted
as they are assumed.

* front assumes the exit and count bounds of back in every cycle except the
  first cycle of the proof, the cycles in which back asserts them, and has
  reset free after that cycle. Over all twelve steps back asserts them with
  reset in the first cycle only, and with reset free in every cycle only over
  two steps (back_reset). front sums in 9 bits and back in 12, which agree
  because both counts stay within 194.
* access assumes that no in-flight count underflows, which front asserts and
  proves only under the bounds of back above.

5. Coverage
===========

5.1 Line and Branch Coverage
----------------------------

``make coverage`` builds every testbench with Verilator line and user
coverage, runs every unit and top-level test once and merges the data with
``verilator_coverage``. The merged data is converted to an lcov trace file
with ``verilator_coverage --write-info``, and lcov computes the figures over
the files in ``rtl/``. A line counts where Verilator places a line
point, and a branch is one arm of an if, case or conditional operator as
Verilator reports it. The target is 90% of lines and 90% of branches. It fails
below either figure, and also when a tool is missing or a run fails, times out
or leaves no data. A test listed in ``dv/tests/known_failures.txt`` is not run
for coverage and is named in the target's output, so its data is missing from
the figures until it passes. In ``make ci`` the runs are those of the test
phase (section 1), and a known failure runs there but its data is left out
of the figures in the same way.

One kind of region is excluded, by the lcov settings in
``dv/coverage.lcovrc``: every ``ifndef SYNTHESIS`` block. These blocks hold
the assertions, their checker state and the RAM test backdoor, and they are
absent from the netlist. No functional code is excluded. The functions of
nwl_pkg carry no Verilator points and are not counted.

5.2 Cover Points
----------------

The cover points are SVA cover properties in ``dv/tb/nwl_cover.sv``, bound
into the units of the top-level testbench, so only the top-level tests count
towards them. Verilator's get_coverage() returns 0, so the hit counts are read
from the merged coverage data by ``scripts/cover_points.py``. ``make
coverage`` fails when a point of the following table has no hit, and when the
data holds a cover point that the table does not list.

=========================  ===================================================
Cover point                Reached when
=========================  ===================================================
``c_four_starts``          Four starts in one beat
``c_fifth_start``          More than four starts in one beat
``c_start_seg0``           A start in segment 0
``c_start_seg1``           A start in segment 1
``c_start_seg2``           A start in segment 2
``c_start_seg3``           A start in segment 3
``c_start_seg4``           A start in segment 4
``c_start_seg5``           A start in segment 5
``c_start_seg6``           A start in segment 6
``c_start_seg7``           A start in segment 7
``c_win_straddle``         A beat ends with fewer than four segments of a
                           window started in it, and the next beat continues
                           the packet
``c_wait_timeout``         A window is completed by the time-out
``c_open_start``           A start inside an open packet
``c_orphan``               An orphan segment
``c_win_drop``             A window is dropped at a full window FIFO
``c_wfifo_deep``           The window FIFO holds 16 or more windows
``c_engines_both``         Both engines take a packet in the same cycle
``c_res_fifo_full``        The result FIFO holds 64 entries
``c_res_fifo_drained``     The result FIFO becomes empty after holding entries
``c_res_room_one``         Two results arrive with room for one
``c_res_gap_carry``        A result is written with the loss carried from
                           dropped results
``c_res_gap``              A result leaves with a gap count above zero
``c_res_gap_saturated``    A result leaves with a gap count of 65535
``c_res_held``             A result is held on the output with ready low
``c_exc_rx_error``         RX_ERROR result
``c_exc_no_program``       NO_PROGRAM result
``c_exc_unknown_first``    UNKNOWN at step 0
``c_exc_truncated_first``  TRUNCATED at step 0
``c_exc_window_first``     WINDOW at step 0
``c_exc_malformed_first``  MALFORMED at step 0
``c_exc_progress_first``   NO_PROGRESS at step 0
``c_exc_unknown_last``     UNKNOWN at step 11
``c_exc_truncated_last``   TRUNCATED at step 11
``c_exc_window_last``      WINDOW at step 11
``c_exc_malformed_last``   MALFORMED at step 11
``c_exc_progress_last``    NO_PROGRESS at step 11
``c_exc_depth_last``       DEPTH at step 11
``c_exc_checksum_first``   CHECKSUM at step 0
``c_exc_checksum_middle``  CHECKSUM at step 5
``c_exc_checksum_last``    CHECKSUM at step 11
``c_exc_checksum_lanes``   Both output lanes carry a CHECKSUM result in one
                           cycle
``c_csum_inner_fail``      CHECKSUM on the IPv4 header after the inner
                           Ethernet header of VXLAN (standard program)
``c_csum_inner_pass``      A parse with no exception whose map holds IPv4
                           after VXLAN (standard program)
``c_csum_odd_pass``        A word with ``csum_en`` passes the sum of a
                           range of odd size from 3 to 63 bytes
``c_csum_odd_fail``        Such a word fails it with CHECKSUM
``c_csum_large_fail``      Such a word of size above 64 raises CHECKSUM
``c_stride_two``           A valid word read for an active packet strides a
                           field by 2 bytes
``c_stride_four``          Such a word strides a field by 4 bytes
``c_stride_eight``         Such a word strides a field by 8 bytes
``c_ctz_zero``             A CTZ of an active packet's pipeline gives 0
``c_ctz_low``              A CTZ of an active packet's pipeline gives 1 to 14
``c_ctz_high``             A CTZ of an active packet's pipeline gives 15 to 31
``c_ctz_empty``            A CTZ of an active packet's pipeline gives 32
``c_stride_again``         A word with a strided field is applied and its
                           CONTINUE leads to its own index at the next step,
                           as the MPLS word of the standard program does
``c_apb_unmapped_read``    A read of an unmapped address is refused
``c_apb_unmapped_write``   A write to an unmapped address is refused
``c_cmd_active``           A CMD write to the active bank is refused
``c_cmd_lock``             A CMD write to the other bank is refused in the
                           STAMP_LAG cycles after it was active, with no packet
                           of it counted in flight
``c_cmd_inflight``         A CMD write to the other bank is refused with
                           packets of it in flight
``c_cmd_check_busy``       A CMD write to a free shadow bank is refused while a
                           check runs
``c_cmd_table3``           A CMD write is refused for TABLE 3
``c_cmd_ucode_step``       A microcode CMD write is refused for STEP above 11
``c_cmd_tcam_step``        A transition CMD write is refused for STEP above 11
``c_cmd_ucode_index``      A microcode CMD write is refused for INDEX above 15
``c_cmd_port_index``       A port CMD write is refused for INDEX above 7
``c_ucode_read``           A microcode entry is read over APB
``c_reset_traffic``        Reset is asserted with segments on the bus
``c_reset_first_apb``      An APB access in the first cycle after reset
``c_reset_first_start``    A packet start in the first cycle after reset
``c_reset_setup_apb``      An APB setup phase in a reset cycle followed by
                           another reset cycle
``c_reset_last_apb``       An APB setup phase in the last reset cycle
``c_commit_four_starts``   An accepted strobe in a beat of four starts
``c_commit_pending``       An accepted strobe in the beat after a start in
                           segment 5 to 7 whose window was still open
``c_revert_drain``         COMMIT_STATUS reads an accepted REVERT strobed
                           during a drain
``c_commit_in_use``        COMMIT_STATUS reads BANK_IN_USE for a COMMIT
                           strobed during a drain
``c_strobe_check_busy``    COMMIT_STATUS reads ACCESS_BUSY for a strobe while
                           a check runs
``c_pin_check_access``     ``i_commit`` in the access cycle of an accepted
                           check start
``c_pin_check_setup``      ``i_commit`` in the setup cycle of a check start
                           that is refused
``c_cmd_setup_old``        ``i_commit`` in the setup cycle of a CMD write to
                           the active bank, write rejected
``c_cmd_setup_shadow``     ``i_commit`` in the setup cycle of a CMD write to
                           the shadow bank, write rejected
``c_cmd_access_old``       ``i_commit`` in the access cycle of a CMD write to
                           the active bank, write rejected
``c_cmd_access_shadow``    ``i_commit`` in the access cycle of a CMD write to
                           the shadow bank, write accepted
``c_pin_local``            ``i_commit`` and the local strobe in one cycle,
                           accepted
``c_refuse_not_armed``     COMMIT_STATUS reads NOT_ARMED
``c_refuse_not_checked``   COMMIT_STATUS reads NOT_CHECKED
``c_refuse_check_failed``  COMMIT_STATUS reads CHECK_FAILED
``c_refuse_crc``           COMMIT_STATUS reads CRC_MISMATCH
``c_refuse_no_revert``     COMMIT_STATUS reads NO_REVERT
``c_rule_reach``           CHECK_STATUS reads a failed check with rule REACH
``c_rule_extract``         CHECK_STATUS reads a failed check with rule EXTRACT
``c_rule_copy``            CHECK_STATUS reads a failed check with rule COPY
``c_rule_key``             CHECK_STATUS reads a failed check with rule KEY
``c_rule_opcode``          CHECK_STATUS reads a failed check with rule OPCODE
``c_rule_source``          CHECK_STATUS reads a failed check with rule SOURCE
``c_rule_action``          CHECK_STATUS reads a failed check with rule ACTION
``c_copy_edge_pass``       A passing check after a microcode write with a copy
                           that ends at region byte 63
``c_copy_across_fail``     A COPY failure after a microcode write with a copy
                           across region byte 63
``c_access_active``        A CMD write to the active bank is rejected with no
                           drain in progress
``c_access_draining``      A CMD write to the shadow bank is rejected during a
                           drain
``c_access_done_first``    A CMD write to the shadow bank set up in the first
                           cycle of a high ``o_commit_done`` is accepted
``c_drain_ready_low``      A drain ends with results held and ready low since
                           the strobe
``c_reset_drain``          Reset is asserted during a drain
``c_reset_check``          Reset is asserted while a check runs
``c_reset_first_strobe``   ``i_commit`` in the first cycle after reset
``c_irq_tbl_err``          ``o_irq`` rises with only TBL_ERR enabled
``c_irq_refused``          ``o_irq`` rises with only COMMIT_REFUSED enabled
``c_irq_drain_done``       ``o_irq`` rises with only DRAIN_DONE enabled
``c_irq_check_done``       ``o_irq`` rises with only CHECK_DONE enabled
``c_check_end_busy``       CHECK_STATUS set up CHECK_CYCLES - 1 cycles after
                           the start's access cycle reads BUSY
``c_check_end_done``       CHECK_STATUS set up CHECK_CYCLES cycles after the
                           start's access cycle reads DONE
``c_flip_single_data``     One data bit of a microcode word is flipped
``c_flip_single_code``     One code bit of a word is flipped
``c_flip_double_data``     Two data bits of one chunk are flipped
``c_flip_double_code``     Two code bits of one chunk are flipped
``c_flip_step_first``      A flip at step 0
``c_flip_step_middle``     A flip at a step from 1 to 10
``c_flip_step_last``       A flip at step 11
``c_flip_engine0``         A flip in engine 0's copy
``c_flip_engine1``         A flip in engine 1's copy
``c_ecc_result_first``     ECC result at step 0
``c_ecc_result_middle``    ECC result at a step from 1 to 10
``c_ecc_result_last``      ECC result at step 11
``c_log_corr_engine0``     An ECC_LOG read holds a corrected traffic read of
                           engine 0
``c_log_corr_engine1``     The same for engine 1
``c_log_uncorr_engine0``   An ECC_LOG read holds an uncorrectable traffic
                           read of engine 0
``c_log_uncorr_engine1``   The same for engine 1
``c_log_table_corr``       An ECC_LOG read holds a corrected CMD or check
                           read
``c_log_table_uncorr``     An ECC_LOG read holds an uncorrectable CMD or
                           check read
``c_ecc_cmd_read_uncorr``  An accepted CMD write completes with PSLVERR
``c_ecc_check_rule``       A CHECK_STATUS read reports rule 8
=========================  ===================================================

The table replacement points are written from the ports and the APB traffic
of ``nwl_top`` and name no signal inside the design. They follow the armed
action, a running check and the staging registers from the transfers. The
active bank is taken from every read of EPOCH and changes when
``o_commit_done`` falls in the cycle after a strobe. A REVERT accepted during
a drain leaves ``o_commit_done`` low, so the bank followed by the points is
correct again only after the next read of EPOCH.

The saturation of the window FIFO gap carry has no cover point, because no
input reaches it. The FIFO frees two entries in every cycle and nwl_rx keeps
the first four starts of every beat, so a kept window follows every few
dropped ones and the carry stays far below 65535. The saturating adder is
kept so that the gap can never wrap.

The exception points cover every kind that this release can raise. ECC is
raised only by the bit flips of the microcode error tests, which have their
own points. The exception points of the checksum are written from the result
ports, so a passing checksum is seen there only through the standard program's
map. The size points are written inside nwl_step in cycle 8, for a step of
an active packet whose word has ``csum_en`` and whose outcome is NONE, DEPTH
or CHECKSUM, the outcomes that follow the judgement of the sum. A range that
touches an unavailable byte raises TRUNCATED or WINDOW first, so it is not
counted. Size 1 is left out of the odd points because its pass bit is
constant, and a size above 64 has no pass point because it never passes. RX_ERROR and NO_PROGRAM are
raised before step 0 and carry step 15, and DEPTH is raised only at step 11. A
transition index cannot be out of range, since the 5-bit INDEX field addresses
exactly 32 entries.

5.3 Results
-----------

The last run of ``make coverage``, in a clean-clone ``.ci/run`` at commit
0ce8d5d, passed all 103 runs (91 top-level and 12 unit tests). It measured
1,691 of 1,718 lines (98.4%) and 4,640 of 4,750 branches (97.7%), and all 120
cover points were hit. Verilator writes a
branch record for each module, and the twelve stages are one module, so a
branch of nwl_step counts once for all steps. Each testbench build keeps its
own records, so a branch is counted once in every build that holds its
module, and it is unreached in a build whose tests never take it even where
another build does. ``top-multi2_commit`` is not part of the coverage runs,
because its build holds no coverage points.

The 27 lines and 110 branch records that this run did not reach are listed
by unit and class in the following table, from its lcov data. A line counts as unreached when no
build reaches it. Class Construction marks points that no input of the build
can reach. The run before ``unit-cfg_rules`` was added also left 16 branch
records of nwl_check unreached in the ``unit-cfg`` build, which that test now
reaches. No point is left that a legal input or an input past the traffic
contract reaches.

=================  ==========  =====  ========  ============  ==============================
Unit               Build       Lines  Branches  Class         Reason
=================  ==========  =====  ========  ============  ==============================
nwl_check_crc      All three   16     57        Construction  Constant functions of the CRC
                                                              matrices, which run at
                                                              elaboration
nwl_secded_enc     All four    8      40        Construction  Constant function of the
                                                              parity matrix
fakeregfile_32x46  All three   2      6         Construction  Bit flip backdoor of the macro
                                                              model, which holds no ``ifndef
                                                              SYNTHESIS`` block. No design
                                                              logic calls it, and no test
                                                              flips a bit of the window or
                                                              result FIFO, which hold no
                                                              code
nwl_ext            All three   1      3         Construction  Case default. A field ends at
                                                              bit 543 at most, so the
                                                              selector never reaches 3
nwl_wfifo          Top level   0      2         Construction  Gap carry saturation, see
                                                              below
nwl_ucode          unit-check  0      2         Construction  The bench ties the traffic
                                                              read enables low. Reached in
                                                              the other builds
Total                          27     110
=================  ==========  =====  ========  ============  ==============================

The saturation of the window FIFO gap carry cannot be reached from reset. A
cycle with a write keeps at least one window, because the FIFO frees two
entries in every cycle, and the kept window takes the carry. The carry then
restarts from the dropped windows of that cycle, each of which adds its gap of
at most eight and one, so it never exceeds 36.

Both builds of ``tb_nwl_rx`` recorded one pass through the saturation branch,
in ``unit-rx`` and in ``unit-rx_contract``. A scratch build of that bench with
a print on the branch showed it taken only twice, in the first cycles with
reset asserted, where the carry register and the window registers of nwl_rx
still hold their random initial values. It was never taken after reset in
either test, with the initialization seed of ``make test`` or with seeds 3 and
7.

The three checksum size points were hit 415 (``c_csum_odd_pass``), 445
(``c_csum_odd_fail``) and 113 (``c_csum_large_fail``) times in that run,
counted in cycles over the 24 instances of nwl_step, nearly all in
``top-random_csum``. The standard program checks only IPv4 headers of 20 to 60
bytes, so its cases reach none of them.

The eight points of strided fields and CTZ were counted in coverage runs of
``top-cases_lstack``, ``top-cases_lstride``, ``top-cases_std`` and
``top-random_stride_1`` to ``_3`` only, not in a whole ``make coverage``. Each
was hit in at least two of these runs. Over the six runs the stride points
were hit 9,991 (2 bytes), 5,438 (4 bytes) and 3,052 (8 bytes) times, the CTZ
points 5,958 (0), 4,751 (1 to 14), 935 (15 to 31) and 1,476 (32) times, and
``c_stride_again`` 969 times, of which 69 in the standard program's cases.

6. Planned Tests
================

No case is left for a part that is not built. The checksum case DR-8 of the
Design Review Findings is tested by the directed cases of section 3.7 (P2,
P3, R3 to R6 and O12 of ``top-cases_csum``, K15, K16 and K18 of
``top-cases_std_csum``) and by the availability cuts of ``unit-csum``.

7. Mutants
==========

Thirty one-line faults are drawn once from the RTL by ``scripts/mutants.py``,
half in control logic, and kept in ``dv/mutants/mutants.tsv`` with the test
that must catch each. These are deliberate test bugs. ``make mutants``
applies each fault to a copy of the tree and runs its test. When the recorded
line no longer holds the old text, the old text is searched for in the file
and used if it occurs exactly once, and otherwise the row fails as a line that
is gone. A build error, a time-out or a line that is gone is reported and is
never counted as a kill.

The second release replaced ``nwl_cfg`` and added ``nwl_commit`` and
``nwl_check``. Rows M09 and M11 left the table, because their lines are gone
(the in-flight sum moved to ``nwl_commit`` and the strobe record was
rewritten). Ten rows, M31 to M40, were then drawn with ``mutants.py draw 10``
from the four files of the configuration units (``nwl_cfg``, ``nwl_commit``,
``nwl_check`` and ``nwl_check_crc``), and the commit and check units joined
the CI run with ``unit-cfg`` and ``unit-check`` as their tests. The third
release added 18 rows, M42 to M59, drawn for ``nwl_secded_enc``,
``nwl_secded_dec``, ``nwl_csum`` and ``nwl_cnt`` and for the changed
``nwl_ucode``, ``nwl_step``, ``nwl_check``, ``nwl_cfg`` and ``nwl_commit``, so
that the table holds 57 rows. The label stack release added 10 rows, M60 to
M69, drawn with ``mutants.py draw 10`` from the four changed files of the
step and the check (``nwl_ext``, ``nwl_alu``, ``nwl_check`` and
``nwl_step``), so that the table holds 67 rows. Only M64 lies on a line that
the release added, since the draw takes any unused line of the named files.
Run alone with ``mutants.py run``, seven of the ten were killed by their unit
tests and M61, M64 and M65 were proved equivalent.

Two rows were moved when the APB response became registered, because the
lines they were drawn from were replaced. M23 applies the same operator to
the IRQ_ENABLE write decode, which now compares the registered address, and
M27 inverts ``cmd_accept`` in the next value of the registered PREADY, as it
did in the old combinational PREADY.

A fault that no test can catch is proved equivalent instead. For a row whose
test is ``dsec``, Yosys reads the unit with ``SYNTHESIS`` and ``FORMAL``
defined, so the RAM wrappers keep their flop arrays, maps its RAMs to flops,
starts every flop at zero and writes it as AIGER before and after the fault,
and the ``dsec`` command of ``yosys-abc`` must report the two networks
equivalent. A difference, an undecided proof or a time-out fails the row. Note
that the proof starts both netlists with every flop at zero and covers the
states reachable from there, and that undefined values are tied to zero, so a
fault whose only effect is an X on an output would not be found. The proved
rows are listed in the following table.

=====  ======  ==================================================================
Row    Unit    Reason for equivalence
=====  ======  ==================================================================
M07    alu     Code 5 would set bit 5 of a 5-bit one-hot vector, so that write is
               discarded
M08    ucode   The extra bank iteration indexes past the two-bank arrays, so its
               writes are discarded
M10    rx      ``byte_index`` stays below 128, so the narrower cast keeps its value
M15    key     The two-bit result of s - 8 and of s + 8 is the same modulo 4
M18    alu     The extra iteration indexes past the four opcodes, so its write is
               discarded
M26    out     When ``unread_r`` equals ``read_space`` both arms of the minimum
               give the same value
M28    disp    The extra lane iteration indexes past the two-lane arrays, so its
               writes are discarded
M37    cfg     The wider zero fill is cut back to the 384-bit width of the
               constant, so its value is unchanged
M61    step    Of two equal reach values either is the larger, so the tree takes
               the same value
M64    ext     The extra phase iteration indexes past the 32-bit phase vector, so
               its write is discarded
M65    check   The wider zero fill is cut back to the 384-bit width of the
               constant, so its value is unchanged
=====  ======  ==================================================================

Row M39 is waived. Its loop reads a ninth extract field past the end of the
microcode word in the check's EXTRACT rule. Verilator reads zero there and
the proof ties the undefined read to zero, so neither a test nor ``dsec`` can
show the fault, while in four-state simulation and in synthesis the read is
undefined.

In the last clean-clone ``make ci``, 48 of the 57 rows were killed by their
tests, the eight proofs passed and M39 survived as waived. An earlier
``make mutants`` run, on the design with the registered drop report of the
window FIFO, failed M10, also when run alone,
because Yosys reached the memory limit of the run while it wrote the netlist
of ``nwl_rx`` for the proof, so that proof runs close to its limit. A mutant
build starts from a copy of the prebuilt model folder of its test (``make
model-dir-<test>`` names it), so only the C++ files that the fault changes
are compiled again. In ``make ci`` the plain unit builds are made only for
the mutant rows, and no plain top-level build is made, because the one
top-level row, M41, adds a hierarchical reference that changes the model
headers, so its build compiles nearly the whole top-level model anyway. The
test of a row writes its log line by line, and the row counts as killed as
soon as the log shows a line starting with ``ERROR``, since every testbench
counts such a line as an error and a test with an error fails. A row whose
test passes still runs it to the end.

Row M41 is placed, not drawn. It holds the microcode half of the step 11
fault of section 3.6, in which both engines of step 11 read their microcode
from the active bank instead of the bank of their context's epoch. The new
line reads the epoch of ``nwl_top`` by a hierarchical reference. A row
changes one line, so the transition half of the fault is not in the table.
The test of the row is ``top-commit_access_bank``, the shortest test found to
kill it. On a copy with the same fault it stopped with 87 errors at 60.6 us of
simulated time, ahead of the seven other directed tests that killed that copy
(60.7 us to 79.4 us) and of ``top-commit_random_long`` (984.8 us). The unit
``step`` is a CI unit, so ``make mutants`` runs the row.

8. Gate-Level Runs
==================

Two runs check the block with units as ASAP7 netlists: ``make gate-sim``
runs a top-level test in Verilator, and ``make gate-reset`` starts the block
from X in Icarus Verilog. ``make gate-csum`` runs the unit test of nwl_csum
on its netlist, and ``make gate-cells`` checks the flop models that the
Verilator builds take (section 8.5). All of them belong to ``make pnr``,
which runs outside CI, and all are functional runs at zero delay, without
the cells' timing.

8.1 Netlists
------------

By default the runs take the synthesized netlists of ``make synth`` (the
OpenROAD flow's Yosys netlist before placement) of nwl_rx, nwl_disp, nwl_out
and nwl_cfg, and rebuild them when the RTL or the flow setup changes.
``GATE_FINAL`` names units whose final netlist of ``make pnr`` (``6_final.v``,
after routing and hold repair) is taken instead, from
``GATE_PNR_ROOT/<unit>``, which is ``build/pnr`` unless set. ``make pnr``
passes the units it laid out. A final netlist holds tie cells, clock tree
buffers and hold buffers, and the flow leaves the tap, fill and decap cells
out of it. The platform's cell models cover every cell. Icarus takes them
all, and Verilator takes every flop and latch from models that Yosys writes
from the platform's Liberty file and the other cells from the platform's
Verilog (section 8.5). Each set of netlists builds in its own folder under
``build/gate``.

The units that ``GATE_FINAL`` takes are listed in the following table.

=========  ==========================================  ==========================
Unit       RTL files the netlist replaces              Place
=========  ==========================================  ==========================
nwl_rx     nwl_rx, nwl_rx_contract, nwl_wfifo,         Top level
           nwl_ram_tp
nwl_disp   nwl_disp                                    Top level
nwl_out    nwl_out, nwl_ram_tp                         Top level
nwl_cfg    nwl_cfg, nwl_cnt, nwl_commit, nwl_check,    Top level
           nwl_check_crc
nwl_wfifo  nwl_wfifo                                   In nwl_rx, which is then
                                                       synthesized around it as
                                                       a black box
nwl_loc    nwl_loc                                     Every step (gate-sim),
                                                       stage 0 (gate-reset)
nwl_ext    nwl_ext                                     As nwl_loc
nwl_csum   nwl_csum                                    As nwl_loc
nwl_ucode  nwl_ucode, nwl_secded_enc, nwl_secded_dec,  Every stage (gate-sim),
           nwl_ram_sp                                  stage 0 (gate-reset)
nwl_alu    nwl_alu                                     As nwl_loc
=========  ==========================================  ==========================

Yosys reads the ports of every netlist, and the build fails unless their
names, directions and widths equal those of the unit's RTL and the netlist
ends its module. The step units are those laid out at their specified size.
nwl_key and nwl_tcam are laid out at reduced sizes, so their netlists do not
fit the stage.

8.2 Top-Level Test
------------------

``make gate-sim`` runs the top-level test ``top-cases_std`` in Verilator with
the testbench's flags, on an nwl_top in which the units named above are
netlists and the rest of the stages is RTL. The build fails unless the
dependency lists that Verilator writes name every netlist and none of the RTL
files it replaces. The cover points of section 5.2 bind to signals inside the
units and are left out of this build.

Verilator copies the logic of every instance, and with the netlist of
nwl_loc in all 24 steps the build exceeded its memory limit. A step unit
netlist is therefore a hierarchical block, verilated once for all its
instances. Verilator 5.052 refuses such a block with ``--timing``, as it does
the nwl_top block of section 3.9, so ``dv/gate/hier_build.sh`` verilates the
blocks with ``--no-timing``. The netlists and the cell models hold no
delay other than the zero path delays of the cells' specify blocks, which
Verilator ignores in either mode.

8.3 Reset from X
----------------

``make gate-reset`` starts the netlists in Icarus Verilog with every register
at X and no initial value. Icarus cannot elaborate the stage RTL, so the
twelve stages are instances of one word-level netlist of ``nwl_stage``
written by Yosys after ``proc`` and ``flatten``, each with its own
``i_step`` strap, and the RAM macros are their models. The bench holds
``i_rst_n`` low for two cycles and checks the following:

* ``o_res_valid``, ``o_pready``, ``o_pslverr``, ``o_irq`` and
  ``o_commit_done`` are low from the second reset cycle and known for 200
  cycles after reset.
* ``o_res`` is known whenever it is valid, and ``o_prdata`` at the end of
  every read.
* Every mapped register reads back its reset value (Interface
  Specification, section 5.2).

A second run drives X on the segment fields while their valid bit is low and
on the APB fields while ``i_psel`` is low, and a third run without reset must
fail, which shows that the checks see X.

Icarus copies every instance as well, and with the netlist of nwl_loc in all
24 steps its compiler exceeded the memory limit. A final step unit netlist
therefore goes into stage 0 only (``GATE_STEP_STAGE``). That stage's netlist
is written again as ``nwl_stage_gate`` with the step units read as black
boxes, so that it holds no logic of its own for them, and Yosys writes
nwl_top at word level with that one stage instance retyped. The other eleven
stages keep the netlist of the RTL, so in this case the step unit RTL is read
for them.

8.4 Results
-----------

The runs are listed in the following table. Each was made with ``make
gate-sim``, ``make gate-reset`` and ``make gate-csum``, with ``GATE_FINAL``
naming the final netlist, and with the Liberty flop models in Verilator
(section 8.5). The runs with nwl_csum as a netlist were made on the design
before the window FIFO registered its drop report, and the others on the
current design, the nwl_disp and nwl_out runs after the last change of the
testbench.

=====================  ==============================  ==============================
Netlists               ``make gate-sim``               ``make gate-reset``
=====================  ==============================  ==============================
Synthesized nwl_rx,    Pass. 107 packets, 0 lost,      Pass after 312 cycles, base
nwl_disp, nwl_out,     latency 105 to 106 cycles,      and x_idle runs, and the run
nwl_cfg (no            every result equal to the       without reset failed as it
``GATE_FINAL``)        model                           must
Final nwl_csum in      Pass. 107 packets, 0 lost,      Pass after 312 cycles, as
every step, the four   latency 105 to 106 cycles,      above, with nwl_csum final in
units synthesized      every result equal to the       stage 0
                       model
Final nwl_loc in       Pass. 107 packets, 0 lost,      Pass after 312 cycles, as
every step, the four   latency 105 to 106 cycles,      above, with nwl_loc final in
units synthesized      every result equal to the       stage 0
                       model
Final nwl_alu in       Pass. 107 packets, 0 lost,      Pass after 312 cycles, as
every step, the four   latency 105 to 106 cycles,      above, with nwl_alu final in
units synthesized      every result equal to the       stage 0
                       model
Final nwl_ucode in     Pass. 107 packets, 0 lost,      Pass after 312 cycles, as
every stage, the four  latency 105 to 106 cycles,      above, with nwl_ucode final
units synthesized      every result equal to the       in stage 0
                       model
Final nwl_ext in       Pass. 107 packets, 0 lost,      Pass after 312 cycles, as
every step, the four   latency 105 to 106 cycles,      above, with nwl_ext final in
units synthesized      every result equal to the       stage 0
                       model
Final nwl_cfg, the     Pass. 107 packets, 0 lost,      Pass after 312 cycles, as
other three units      latency 105 to 106 cycles,      above, with nwl_cfg final
synthesized            every result equal to the
                       model
Final nwl_wfifo in     Pass. 107 packets, 0 lost,      Pass after 312 cycles, as
the synthesized        latency 105 to 106 cycles,      above, with nwl_wfifo final
nwl_rx, the other      every result equal to the
three synthesized      model
Final nwl_disp, the    Pass. 107 packets, 0 lost,      Pass after 312 cycles, as
other three units      latency 105 to 106 cycles,      above, with nwl_disp final
synthesized            every result equal to the
                       model
Final nwl_out, the     Pass. 107 packets, 0 lost,      Pass after 312 cycles, as
other three units      latency 105 to 106 cycles,      above, with nwl_out final
synthesized            every result equal to the
                       model
=====================  ==============================  ==============================

``make gate-csum`` passed all 46,448 checks of the unit test on the
synthesized nwl_csum and on the final one. With the synthesized nwl_csum
standing in for a final one, ``make gate-sim GATE_FINAL=nwl_csum`` passed as
well. ``make gate-sim`` and ``make gate-reset`` also passed with synthesized
netlists in place of final ones in the build paths of section 8.1, with
nwl_loc as a step unit and with nwl_wfifo inside nwl_rx as a black box, on
the platform's flop models. These runs are not gate-level results of a
layout.

The gate-level checks have not run on a final netlist of nwl_rx, whose
detailed route needs more memory than the machine has, 20.4 GB at four
fifths of its first iteration.

8.5 Flop Models in Verilator
----------------------------

Verilator 5.052 turns each sequential UDP of the platform's cell models into
processes on the clock that write the cell output with a blocking
assignment. It does not keep the process of a flop ahead of the process of a
flop that its Q drives, directly or through buffers and inverters that it
folds into the read, so the second flop can load the value of the same clock
edge. Every flop and latch model of the platform is built on such a UDP.
The Verilator builds of ``make gate-sim``, ``make gate-csum`` and ``make
gate-cells`` therefore take every flop and latch from models that Yosys
writes from the platform's sequential Liberty file (``read_liberty``), which
update the state with a nonblocking assignment. The build stops unless these
models have exactly the names of the platform's flops and latches, and
``make gate-sim`` and ``make gate-csum`` fail unless Verilator's dependency
lists name this file and none of the platform's sequential models. The
Liberty file gives the clock gate cells no function, so they get no model
and a netlist with a clock gate fails to build. Icarus evaluates the UDPs as
primitives, so ``make gate-reset`` keeps the platform's models.

``make gate-cells`` checks the models in a register pipeline of ten stages,
64 bits wide, built from the flop that synthesis places (DFFHQx4) and the
inverting flops DFFHQNx1 to DFFHQNx3. Each stage is fed by the one before,
directly or through one buffer or inverter. The pipeline must pass in
Verilator with the Liberty models and in Icarus with the platform's models,
and it must fail in Verilator with the platform's models, which shows that it
still meets the race. In that last run all 189 checks failed, the output
arriving two cycles early. A copy of the bench with a check at every stage
found that the flops of stages 5 and 9, each fed directly by a
DFFHQx4, took the value of the same edge, while the flop of stage 4, also fed
directly by a DFFHQx4, did not. Which pairs meet the race depends on how
Verilator orders the processes of the whole model, so a netlist that passes
with the platform's models is not shown free of it.

The earlier failure of a final netlist of nwl_csum, which ran with the
platform's models in Verilator, is taken to be this race. No flop pair of that
netlist was traced, but the failure follows the flop model alone, as described
below. With that netlist in every step, ``top-cases_std`` reported 192 errors.
IPv4 packets ended at step 1 (type 0x20, offset 14) with TRUNCATED or CHECKSUM
where the model raises no exception or another one. Of the 107 results, 32
ended without an exception, 28 with TRUNCATED and 31 with CHECKSUM, against
59, 18 and 8 with nwl_csum as RTL, where every result equalled the model. The
unit test of nwl_csum (``tb_nwl_csum``, section 3.1), built in Verilator with
the netlist and the platform's cell models in place of ``rtl/nwl_csum.sv``,
failed 27,590 of its 46,448 checks with the final netlist and the same number
with the netlist of the flow's synthesis. Yosys proved the synthesized
netlist, read with the cell functions of the platform's Liberty files,
equivalent to a ``synth -noabc`` netlist of the RTL on both outputs
(``equiv_simple -seq 4``), and the unit test passed with both netlists when
only ``DFFHQx4_ASAP7_75t_R`` took the model written from the Liberty file. The
first failing cases of the unit test are listed in the following table.

=============  =====  ======  ====================  ====================
Case           Avail  Size    Seen (pass, touch)    Expected (pass, touch)
=============  =====  ======  ====================  ====================
sweep 0 3      0      3       0, 1                  1, 1 (sum 0xFFFF)
sweep 0 4      0      4       1, 1                  0, 1 (sum 0x0000)
ipv4 header    64     2^32-1  0, 1                  0, 0
cut at 20      20     2^32-1  0, 0                  0, 1
=============  =====  ======  ====================  ====================

``make gate-csum`` runs the same unit test on the synthesized netlist of
nwl_csum, or on its final netlist when ``GATE_FINAL`` names it, with the
cell models of ``make gate-sim``. It passed all 46,448 checks on the
synthesized netlist (11,072 cells, 280 of them DFFHQx4) and on the final
netlist of section 8.4, and built in the same way with the platform's models
it failed 27,590 of them on both. With the Liberty models, ``make gate-sim
GATE_FINAL=nwl_csum`` passed on that final netlist, every result equal to
the model. The netlist that failed was laid out with an earlier budget of
``i_region`` and has not been run again.
