==================================
Newlyn-PRS Design Review Findings
==================================

1. Findings
===========

The architecture was reviewed before design work by working concrete cases
through it. A second pass over the plan added the R2 cases, and the IR cases
were found while the units were integrated. The RC cases come from the
architecture review of table replacement, and the LW cases from the
review of the later work on label stacks and the in-parser drop. Each finding that
held is listed in the following table with its fix and the test or run that
covers it. A finding on a part that is not built yet names the rule that the
specification now states and the planned test in the verification plan.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Two 16-way shift stages reach 256 bit offsets, so a field at region
       bit 256 to 511 returns wrong bits.
     - serious
     - A third 2-way stage of 256 bits, so all 512 offsets are reached.
     - unit-extalu (every offset and width)
   * - DR-2
     - The nibble after the last MPLS label lies beyond the label's size of
       4, so reading it raises MALFORMED.
     - serious
     - A look-ahead bit per field removes it from the MALFORMED reach.
       TRUNCATED and WINDOW still apply.
     - top-exc (PEEK header), top-linerate64 (MPLS payload nibble of the
       tunnel program), unit-stage
   * - DR-3
     - Eight 32-bit fields and four 4-byte key writes cannot key an IPv6
       5-tuple or a whole Ethernet header in one step.
     - serious
     - A key write can copy 1 to 16 region bytes.
     - top-cases_simple, top-scapy_simple (IPv6 addresses copied into the
       key)
   * - DR-4
     - An 8-bit offset wraps for a 2048-byte Hop-by-Hop header at byte 54,
       so a header is parsed twice and the end offset is wrong.
     - serious
     - Offsets at full width, saturating at 65535, and a 16-bit end offset.
       A header start past byte 127 raises WINDOW.
     - top-exc (BIG header of size up to 0xFFFFFFFF)
   * - DR-5
     - A window dropped in receive stays counted in its bank, so the bank
       never drains and every later commit is refused.
     - serious
     - Every drop point removes the packet from its bank's in-flight count.
       An assertion checks that the counts return to zero.
     - Every top-level test reads INFLIGHT back as zero at its end
       (top-win_overflow and top-fifth_start drop packets), proof
       formal-cfg, assertion in nwl_commit
   * - DR-6
     - A pending window and four new windows complete in one beat, and the
       fifth write lands in the bank of the first.
     - serious
     - The pending window counts against four writes per beat. Surplus
       windows are dropped, numbered and reported in the gap.
     - unit-rx
   * - DR-7
     - A REVERT during a check or a table write lets traffic and the
       configuration meet on one RAM port.
     - serious
     - Strobes are refused while a check or table access to the target bank
       is in progress.
     - top-commit_check_busy (COMMIT and REVERT refused with ACCESS_BUSY
       while a check runs), top-commit_cmd_race (strobe in the access cycle
       of an accepted CMD write), top-commit_cmd_busy (COMMIT and REVERT in
       every access and wait cycle of accepted CMD writes and reads of the
       shadow bank, entries read back)
   * - DR-8
     - An inner IPv4 header that runs past byte 127 fails its checksum over
       bytes never received.
     - serious
     - A checksum range that touches an unavailable byte raises WINDOW or
       TRUNCATED, never CHECKSUM.
     - top-cases_csum (ranges cut by the window or packet end),
       top-cases_std_csum (inner IPv4 header past the window), unit-csum
       (every size against an availability cut at every byte)
   * - DR-9
     - A drop at the window FIFO followed by a drop at the result FIFO
       loses the first gap, so a loss becomes silent.
     - serious
     - At every drop point one plus the dropped entry's own gap is added to
       the next kept entry, saturating.
     - unit-rx, unit-out, top-res_overflow, top-win_overflow,
       top-gap_saturate, proofs formal-wfifo and formal-out
   * - DR-10
     - The packet length operand is unknown for packets longer than 128
       bytes.
     - minor
     - The operand is the window length, 128 for longer packets.
     - unit-extalu, top-exc (META header keys the window length)
   * - DR-11
     - With no commit in the first release every packet gets NO_PROGRAM.
     - minor
     - In the first release enabling parsing made bank 0 the committed
       table. From the second release a bank is committed by an accepted
       COMMIT, and PARSE_EN is a global enable only.
     - Every top-level test (each commits its program), top-commit_refusals
   * - DR-12
     - Idle beats inside a window delay it without bound.
     - minor
     - Replaced by R2-1.
     - top-wait_timeout
   * - DR-13
     - Operand select and two dependent 32-bit operations in one cycle
       exceed 3.125 ns.
     - minor
     - Operand select at the end of cycle 5, one-hot AND-OR result selects.
     - make synth, which times every step of the whole design at the slow
       corner and fails on a negative slack.
   * - DR-14
     - The latency budget counted 16 cycles of queueing and missed the
       result FIFO cycle.
     - minor
     - Queueing of at most 9 cycles, total about 114 cycles.
     - top-linerate64, top-linerate65 (latency measured),
       top-contract_queue_limit (every window FIFO wait at the contract edge
       held to 9 cycles)
   * - R2-1
     - A cut-through MAC leaves idle beats inside long frames, and a
       store-and-forward MAC bursts beyond the start contract, so good
       packets get RX_ERROR or are lost.
     - serious
     - Idle segments and beats inside a packet are skipped. A window that
       is still incomplete four beats after its start completes with
       RX_ERROR.
     - unit-rx, top-random_sizes (idles inside packets), top-wait_timeout
   * - R2-2
     - A region copy that runs past the window of a long packet puts zeros
       in the key with no exception.
     - serious
     - An enabled copy that touches an unavailable byte raises WINDOW or
       TRUNCATED like a field.
     - top-exc, unit-stage
   * - R2-3
     - A table write in the commit cycle is accepted for the old bank
       before the strobe beat's starts are counted.
     - serious
     - After an accepted strobe the old bank stays in use until every start
       of the strobe's beat is stamped and counted, for write checks and
       for o_commit_done.
     - top-commit_cmd_race (``i_commit`` in the setup cycle of a CMD write
       to the old bank, starts in the strobe beat), top-commit_access_bank
       (writes to the draining bank)
   * - R2-4
     - A truncated or past-window header reads zeros, misses the transition
       table and is reported as UNKNOWN.
     - serious
     - Only an invalid word ranks above TRUNCATED and WINDOW. A transition
       miss or REJECT ranks below them.
     - top-exc, unit-stage_exc_rank (an invalid word against WINDOW and
       TRUNCATED, REJECT, a miss and the illegal action against both)
   * - R2-5
     - A header that is not recorded leaves a hole in the map that the
       count does not describe.
     - minor
     - A recorded header is written at entry map_count, which then
       increments.
     - top-map, unit-stage
   * - IR-1
     - Parsing is disabled in cycle T while a start is on the bus. The start
       is stamped as parsed but counted in flight only at T+4, so a CMD
       write at T+2 is accepted and changes a table under the packet.
     - serious
     - In the first release a CMD write was rejected for 8 cycles after
       PARSE_EN was last set. From the second release a bank stays in use
       for STAMP_LAG (8) cycles after it stops being active, and a CMD write
       to a bank in use is rejected.
     - unit-cfg (CMD in the setup cycle of a strobe and in the first cycle
       of a high ``o_commit_done``), top-commit_access_bank,
       top-commit_lag_write (start in the strobe beat, CMD write to the old
       bank 1 to 9 cycles after the strobe rejected, accepted once the packet
       has left the steps)
   * - RC-1
     - ``i_commit`` in the first access cycle of a check start is judged
       before the check counts as running, so the strobe is accepted, the
       bank under check becomes active and the check and the traffic read
       it at once.
     - serious
     - The start is decided in its setup cycle and the check is in progress
       from its first access cycle, so a strobe in that cycle is refused with
       ACCESS_BUSY. A strobe in the setup cycle is judged first and, when
       accepted, makes the start refused.
     - top-commit_check_race (both cycles, CHECK_CRC and every result
       against the model)
   * - RC-2
     - The check bounds extracts and key offsets but not region copy
       sources. A word copies 16 bytes from region byte 56, so bytes 64 to
       71 read as zero with no exception, the table passes the check and
       the key is silently wrong.
     - serious
     - The COPY rule compares ``src + count_m1 + 1`` with 64 at full width.
       A copy that ends at region byte 63 passes.
     - top-commit_rule_copy (copy across byte 63 fails), top-commit_copy63
       (copy ending at byte 63 passes and is parsed)
   * - LW-1
     - The standard program uses all sixteen words of every step and 30 of
       its 32 transition entries, so a separate label stack word and its
       entries do not fit.
     - serious
     - One MPLS word takes every label above the first bottom label, at most
       15, and runs again, or takes the bottom label alone when it comes
       first, with the size 4 (CTZ((F0 | 1 << 14) | F3) + 1) and a 13-bit
       look-ahead select of S, TTL and nibble. No word or entry is added.
     - top-cases_lstack (first bottom label at elements 1 to 15, runs
       again, MPLS steps of 1 to 40 labels checked against 1 + ceil((D - 1)
       / 15)), top-scapy_mpls, top-linerate64_mpls, top-linerate65_mpls,
       top-cases_std
   * - LW-2
     - Before any commit, a frame with the MAC error bit gets RX_ERROR, and
       the drop bit takes the mask bit of an unwritten, unreset port entry.
       An invalid port entry with mask bits set marks errored frames.
     - serious
     - The mask is taken only from a valid entry of a committed bank and is
       zero otherwise (Newlyn-PRS Architecture, section 10.2).
     - The in-parser drop is not built yet, so no test covers it.
   * - LW-3
     - Field 0 is strided and key write 0 writes the value of F0. One design
       writes the gathered bits and another the ordinary bits.
     - minor
     - The gathered value replaces the field's value in operands and in
       value key writes alike.
     - top-cases_lstride (the strided field of every stride keyed by a value
       write and counted by CTZ), top-cases_lstack (the label keyed by the
       last MPLS step)
   * - LW-4
     - A stack across byte 127 of a longer packet: the stop bit in byte 128
       reads zero, a stack step runs again at offset 126 without WINDOW, and
       the packet can end in DEPTH instead of WINDOW.
     - minor
     - A strided field never faults, and the MPLS word caps its count below
       the last gathered label and reads its first label with an ordinary
       look-ahead field, which raises WINDOW or TRUNCATED at the step whose
       first label is not received.
     - top-cases_lstack (bottom label at 126 with its S bit in byte 128,
       stacks across byte 127, packets ending inside and right after a
       stack, a bottom bit in a byte not received), top-cases_std (W10,
       W11), top-scapy_mpls
   * - LW-5
     - The published map of Ethernet, three labels, IPv6 changes from five
       entries to four, and the Scapy map check fails.
     - minor
     - The new maps are published. The Scapy check groups the labels above
       the bottom label in runs of 15, one 0x12 entry per run at its first
       label, and gives the bottom label its own entry.
     - top-scapy_std, top-scapy_mpls, top-linerate64_mpls,
       top-linerate65_mpls, test-scapy
