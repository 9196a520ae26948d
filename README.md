# Newlyn-PRS

Newlyn-PRS is a microcode-programmable packet parser for one 400 Gb/s port
group, written in SystemVerilog. It taps a 2048-bit segmented receive bus with
up to four packet starts per beat, captures the first 128 bytes of every
packet and parses them in two engines of twelve header steps at 320 MHz. It
returns one result per packet, in arrival order, holding a 512-bit lookup key,
a header map of up to twelve (type, offset) pairs and an exception record.
All protocol knowledge is in tables that are loaded over APB. The tables are
replaced under traffic: software writes a shadow bank, the block checks it
and computes its CRC, and one strobe commits it, so every packet is parsed by
exactly one table version.

```
 segment bus                                                       result stream
 8 x 256 bit  +--------+   +---------+   +----------------------+   +--------+  2 lanes
 ------------>| nwl_rx |-->| nwl_disp|-->| nwl_stage 0 .. 11    |-->| nwl_out|--------->
              | window |   | start   |   |  engine 0  nwl_step  |   | merge  |
              | FIFO   |   | table   |   |  engine 1  nwl_step  |   | FIFO   |
              +--------+   +---------+   |    (with nwl_csum)   |   +--------+
                   |            ^        |  nwl_ucode (SECDED)  |       |
                   |            |        |  nwl_tcam            |       |
                   v            |        +----------------------+       v
              +-------------------------------------------------------------+
 APB4 <------>| nwl_cfg: registers, table access, interrupts                |--> o_irq
 i_commit --->| nwl_cnt: counters and microcode error log                   |--> o_commit_done
              | nwl_commit: epoch, banks, strobe, drain, in-flight counts   |
              | nwl_check: shadow bank CRC-32 and consistency rules         |
              +-------------------------------------------------------------+
```

## Features

- Eight 256-bit segments per beat, up to four starts per beat, no backpressure.
- Idle segments and beats inside a packet are skipped. Every break of the
  traffic contract has a defined, counted outcome.
- Two engines at one packet per cycle each (640 Mpps), twelve steps of eight
  cycles, fixed latency for every program and depth.
- Per step: 16 microcode words of 384 bits, a 64-byte region at any byte
  offset, eight field extractors at any bit offset (1 to 32 bits), three
  four-operation pipelines with an if-then-else select, a 32-entry ternary
  transition table, four key writes (values or 1 to 16 byte copies) and a
  ones' complement header checksum over the header's region bytes.
- Microcode words are stored as six 64-bit chunks, each with a Hsiao (72, 64)
  SECDED code, in every bank and engine copy. A single-bit error is corrected
  on every read. A double-bit error raises ECC for the packet that reads the
  word, and nothing of the word is used. CMD reads return corrected data or
  end with PSLVERR, the check fails such a word with its own rule, and the
  first error is kept in ECC_LOG with two interrupt bits.
- Exception record with kind, step, header type and offset. A failed packet
  passes through the remaining steps unchanged and in order.
- 64-entry result FIFO behind a two-lane output register with a skid
  register, so `i_res_ready` drives flops only. A lost packet is always
  reported in the gap field of the next result.
- APB4 configuration port with indirect table access, sticky interrupts and
  23 event counters (results in all and by exception kind, drops, contract
  breaks, corrected and uncorrectable microcode reads, accepted and refused
  strobes). Every output port is driven from a flop.
- Two table banks. Every packet is stamped with an 8-bit epoch at its start
  beat, and every table read for it uses the bank of that epoch. Software
  reads and writes only the shadow bank. Access to the active bank or to a
  bank still in use is rejected with PSLVERR and flagged.
- A check of the shadow bank reads its 584 entries in 600 cycles without
  stalling traffic, computes the CRC-32 of the image and applies seven
  consistency rules, including reachability step by step, and an eighth for
  a word with an uncorrectable error.
- COMMIT is accepted only for a checked, passing image whose CRC equals the
  armed CRC. REVERT returns to the previous image without a rewrite, also
  while it drains. Refused strobes record one of seven reasons. The strobe is
  `i_commit` or a register bit, and packets from the next beat take the new
  epoch. `o_commit_done` rises when the old bank's last packet has left the
  steps. One `i_commit` switches every instance of a chip, and each records
  its first new sequence number (Programming Reference, section 8.4).
- RAM arrays over 4,096 bits are built from ASAP7 fakeram7 and fakeregfile
  macros behind `nwl_ram_sp` and `nwl_ram_tp`, and simulated with models of
  those macros.

The standard program (`dv/tests/cases/std.nwl`, Programming Reference
section 7) parses, from its tables alone:

| Protocol | Header map type | Parsed |
|---|---|---|
| Ethernet II | 0x10 | Always, also as the inner frame of VXLAN |
| 802.1Q and 802.1ad tags | 0x11 | Stacked to any depth the twelve steps allow |
| MPLS | 0x12 | One label per step, IPv4 or IPv6 chosen by the nibble after the bottom label, DEPTH when the bottom is not reached by step 12 |
| ARP | 0x13 | Size from the address lengths |
| IPv4 | 0x20 | Options (IHL x 4), header checksum checked (CHECKSUM when wrong), IHL below 5 is MALFORMED, a non-first fragment ends the parse |
| IPv6 | 0x28 | Chains of Hop-by-Hop (0x29), Routing (0x2A), Destination (0x2B), Fragment (0x2C) and AH (0x2D, also after IPv4) headers |
| TCP | 0x30 | Data offset x 4, below 5 is MALFORMED |
| UDP | 0x31 | RTP on a programmable destination port range (16384 to 32767), VXLAN on 4789 |
| ICMP and ICMPv6 | 0x32 | One word for both |
| RTP | 0x33 | Version 2 checked, size 12 + 4 x CC |
| VXLAN | 0x34 | Continues into the inner Ethernet and its whole stack |

The IPv4 header checksum is checked on the outer and on the inner header of
VXLAN. The program does not check the IPv4 and IPv6 version nibbles, the
VXLAN I flag or the position of a Hop-by-Hop header. The key keeps the innermost VLAN
ID and the bottom MPLS label only, and ARP addresses are not keyed. NO_PROGRESS
cannot be raised by this program, since every size formula adds a constant.

The feature set of all three releases is built: SECDED on the microcode,
the header checksum, the counters and the several-instance commit come on
top of the two banks, epochs, check, commit, drain and revert. No release is
claimed, because the layout of the current units is not complete (see Known
issues).

## Layout

| Path | Content |
|---|---|
| rtl/ | Design, one module per file, file list rtl/nwl_top.f |
| rtl/macro/ | Simulation models of the ASAP7 RAM macros, file list rtl/macro/macro.f |
| sw/nwl_regs.h | Register map for software |
| doc/ | Interface specification, programming reference, design description, design review, verification plan |
| dv/model/ | C reference model, program reader, APB loader and random program generator, called over DPI |
| dv/tb/ | Top-level testbench and the cover properties |
| dv/unit/ | Unit testbenches |
| dv/tests/cases/ | Programs and packet cases written for the tests, with the generator of the standard cases |
| dv/mutants/ | Mutant table (deliberate test bugs) |
| dv/formal/ | SymbiYosys proofs and their harnesses |
| dv/scapy/ | Scapy packet and header offset generators |
| syn/ | Lint waivers, OpenROAD flow configuration, SDC and timing report |
| scripts/ | Test, lint, elaboration, coverage and mutant scripts |

## Use

The test command is `make ci`, which runs `make lint`, `make elab`, `make
test`, `make coverage`, `make formal`, `make formal-sim` and `make mutants`
side by side under one job server of `nproc` jobs (`CI_JOBS=` overrides it).
The proofs of `make formal` run three at a time beside it (`FORMAL_JOBS=`). Each phase writes
its log to `build/ci/<phase>.log` and prints one PASS or FAIL line. Verilator
5.052, slang, Yosys with read_slang, yosys-abc, SymbiYosys with Bitwuzla,
lcov, gcc, GNU make 4.4 and Python 3 are needed, and `make test` installs
Scapy 2.8.0 from PyPI into a virtual environment in the build folder.
`.ci/run` installs missing tools and runs `make ci`.

### CI phases and run time

`make ci` starts the proofs, the two top-level models (with and without
coverage) and the two-instance model first, then the unit models, and each phase starts once the models
and inputs it needs are built. Within a phase the longest jobs start first:
the proofs by their CPU time, the top-level tests listed in `TOP_FIRST`
ahead of the others, and the mutant rows with a top-level test ahead of the
unit rows. A mutant build starts from a copy of the prebuilt model folder of
its test (`make model-dir-<test>` names it), so make recompiles only the C++
files whose text the fault changed. The top-level model is verilated without
the DFG pass, as the unit models are, so that its headers stay the same on
one-line changes. No compiler cache is used, because in a clean clone the
only C++ compiled twice with the same text is the Verilator runtime and the
C model, about 10 s of CPU time per model. Each phase line gives its wall
time and the CPU time of its processes, and the closing line gives the CPU
time of the whole run.

The times below were measured job by job, with at most two compile jobs or
two tests at once, on an 8-core machine that other builds kept at a load
average of 9 to 21. The wall times are therefore longer than on an idle
machine, and the CPU times are the figures to plan with. A whole `make ci`
was not run for them.

| Job | Measured with | CPU (s) | Wall (s) |
|-----|---------------|--------:|---------:|
| Top-level model, without the DFG pass | `make build/top/Vtb_top` | 321 | 220 |
| Top-level model, with the DFG pass (before) | the same | 445 | 286 |
| Top-level model with coverage | `make build/cov/top/Vtb_top` | 457 | 351 |
| Unit models, seven builds | `make` of each unit model | 634 | 534 |
| Largest unit models, `tb_nwl_check` and `tb_nwl_stage` | as above | 200, 179 | 165, 160 |
| Top-level tests, 68 runs, two at a time | the `top-` targets of `make test` | 1,091 | 1,799 |
| Longest top-level tests, `commit_random65`, `_64` and `_long` | as above | 208, 207, 124 | 379, 376, 192 |
| Unit tests, model self-test and Scapy check | `make unit-<name>`, `test-model`, `test-scapy` | 15 | 24 |
| `top-linerate64` on the coverage model | its command with a coverage file | 57 | 58 |
| Proofs, two at a time | `make formal FORMAL_JOBS=2` | 1,070 | 1,023 |
| Longest proofs, chain, front, out, back | as above, prove and cover tasks | 227, 150, 150, 139 | 401, 254, 290, 272 |
| Mutant M41, whole top-level model built again (before) | `scripts/mutants.py run M41` | 516 | 502 |
| Mutant M41, from the prebuilt top-level model | the same | 62 | 59 |
| Mutants, all 39 rows one at a time: 30 killed, 8 proved, 1 waived | `make mutants MUTANTS_JOBS=1` | 1,028 | 813 |
| Mutants with a `dsec` proof (M07, M08, M28, M37) | the same, one row at a time | 3 to 23 | 3 to 17 |
| Mutants with `unit-stage` (M03, M04) | as above | 33, 41 | 31, 36 |
| Mutants with other unit tests (M01, M02, M06, M14, M32, M35) | as above | 5 to 11 | 5 to 11 |
| Lint | `make lint` | 37 | 44 |
| Elaboration | `make elab` | 31 | 19 |

Outside CI, `make synth` runs the OpenROAD flow's synthesis on ASAP7 and
times the netlist with OpenSTA at the slow corner, and fails on a negative
slack. For the whole design it synthesizes nwl_stage once and nwl_top around
it, then times both (`make synth-sta` repeats the timing alone). `SYN_TOP=`
picks one unit, and `SYN_KEEP_HIER=1` keeps the unit hierarchy of
nwl_stage, so that its timing reports the ports of the units inside a step. `make pnr` lays out
the units one by one with the same flow configuration and SDC, reports them
with `syn/pnr_report.py`, and runs the gate-level checks, `make gate-sim`,
`make gate-reset` and `make gate-csum` (Verification Plan, section 8), on the
final netlists of the units it laid out. `make sweep-random
SEEDS="..."` runs the random-program test over more seeds.

## Measured results

The simulation figures below were measured by the make targets named with
them, in Verilator with assertions on. Latency is counted from the beat that
carries the start segment to the first cycle in which the result is valid.

| Figure | Target | Requirement | Measured |
|---|---|---|---|
| Back-to-back 64-byte frames at 400 Gb/s, twelve-step tunnel program, ready high | `make top-linerate64` | no lost result over 200,000 packets | 200,008 packets, 0 lost |
| 65-byte frames, three segments each, tunnel program, ready high | `make top-linerate65` | no lost result over 200,000 packets | 200,008 packets, 0 lost |
| The same two runs with the standard program | `make top-linerate64_std`, `make top-linerate65_std` | no lost result over 200,000 packets | 200,008 packets each, 0 lost |
| Start-of-packet to result latency, all four line-rate runs | as above | at most 120 cycles, same for every depth and program | 105 to 106 cycles |
| Latency, every other contract-keeping test with ready high | `make test` | at most 120 cycles | 105 to 113 cycles. Above 109 only in the contract-edge tests, where windows wait in the window FIFO, and 105 in every result once that wait is taken off |
| Traffic contract at its edge (a start deficit of 16 windows), tunnel and standard programs, PARSE_EN toggled | `make top-contract_burst`, `top-contract_burst_std`, `top-contract_toggle` | no lost result, window FIFO backlog of 16 | 3,362, 3,668 and 3,700 packets, 0 lost, backlog 16 in each |
| 500 random commits and reverts with random rewrites and checks of the shadow bank between them, back-to-back 64-byte frames at 400 Gb/s, tunnel program with version stamps, ready high | `make top-commit_random64` | no result parsed by mixed versions, none lost, shadow bank writable again within 120 cycles of an accepted strobe, latency at most 120 cycles | 388 COMMITs and 92 REVERTs accepted (40 of them during a drain), 91 strobes refused with the predicted reason. 962,501 results, 0 lost, each equal to the model for its epoch. Writable again after at most 103 cycles (440 probes). Latency 105 to 106 cycles |
| The same with 65-byte frames at the worst alignment | `make top-commit_random65` | as above | 379 COMMITs and 91 REVERTs accepted (33 during a drain), 99 refused. 944,430 results, 0 lost. Writable again after at most 103 cycles (437 probes). Latency 105 to 106 cycles |
| 300 random commits and reverts as above, with 128- to 256-byte frames (10% of 64 bytes) at 400 Gb/s, so that most packets are parsed through all twelve steps | `make top-commit_random_long` | as above, and step 11 entered by at least 40% of the results (a bound of the testbench's own) | 255 COMMITs and 45 REVERTs accepted (17 during a drain), 36 refused with the predicted reason. 233,004 results, 0 lost, each equal to the model for its epoch. Step 11 entered by 126,243 (54%), and 119,502 (51%) would differ if step 11 read the other bank. Writable again after at most 103 cycles (283 probes). Latency 105 to 106 cycles |
| Two instances on one `i_commit`, 120 rounds: COMMITs, REVERTs (also during drains), mixed outcomes (NOT_ARMED, CHECK_FAILED, CRC_MISMATCH) with the revert or recommit recovery run to its end, and strobes in a beat of four starts on every instance, 64- and 65-byte frames at 400 Gb/s (Verification Plan, section 3.9) | `make top-multi2_commit` | every armed instance accepts the same strobe, the result at COMMIT_SEQ is the first of the new epoch, no result parsed by mixed versions, none lost, every shadow bank writable again within 120 cycles of the strobe | 149 strobes over 120 rounds: 79 commit rounds (9 with a REVERT during the drain), 14 revert rounds, 15 mixed rounds (4 NOT_ARMED, 5 CHECK_FAILED, 6 CRC_MISMATCH, recovered 6 times by revert and 9 by recommit) and 12 four-start rounds. 516,045 results, 0 lost, 260 COMMIT_SEQ results checked, every counter equal to the testbench's count. Writable again after at most 104 cycles (236 probes), AND of `o_commit_done` high again after at most 107. Latency 105 to 106 cycles |
| Eight instances as above, 500 rounds, eight traffic profiles including 64- and 65-byte frames at line rate | `make top-multi8_commit` (outside CI) | as above | Passed on the current design in 85 minutes on one core of a loaded machine. 627 strobes over 500 rounds: 321 commit rounds (42 with a REVERT and 14 with a refused COMMIT during the drain), 59 revert rounds, 70 mixed rounds (each with one NOT_ARMED, one CHECK_FAILED and one CRC_MISMATCH instance, recovered 32 times by revert and 38 by recommit) and 50 four-start rounds. 6,022,341 results, 0 lost, latency 105 to 109 cycles, 4,408 COMMIT_SEQ results and the version of every instance after each of the 500 rounds checked. Writable again after at most 104 cycles (3,912 probes), AND of `o_commit_done` high again after at most 107 |
| Directed table replacement tests (Verification Plan, section 3.5): four-start and pending-window commit beats, revert and commit during a drain, strobe races with CMD writes and check starts, every refusal reason, one test per consistency rule, bank access rules, ready low, reset in mid-drain and mid-check, interrupts | `make top-commit_<name>`, 21 targets | all pass | 21 of 21 passed |
| Single-bit microcode errors at line rate: 16 flips of one data bit (or one code bit) of a word read by every packet, in the active bank at steps 0, 5 and 11 of each engine's copy and of both, 64-byte frames, a program in which every packet reads one of two words at each step | `make top-ecc_single_data`, `top-ecc_single_code` | no result changed, every corrected read counted | 15,204 packets each, every result equal to the clean parse. 3,107 and 3,123 corrected reads, equal to CNT_ECC_CORR, ECC_LOG and IRQ bit 9 as predicted |
| Double-bit microcode errors, as above with two bits of one chunk | `make top-ecc_double_data`, `top-ecc_double_code` | ECC exactly for every packet of that engine that reads the word after the flip, every other result unchanged | 15,204 packets each, 3,054 and 3,154 ECC results, each predicted from the read timing of the Interface Specification, section 5.9, equal to CNT_ECC_UNCORR, with ECC_LOG and IRQ bit 10 as predicted |
| Table reads of words with errors | `make top-ecc_cmd_read`, `top-ecc_check` | CMD read corrected or PSLVERR with the stored data bits, check rule 8 with the CRC of the stored data bits | both pass. A single flip passes the check with the clean CRC, a double flip fails rule 8 at its step and index and COMMIT is refused with CHECK_FAILED. 936 corrected reads by traffic of the committed bank with one flip |
| Counters at the end of every top-level test | every `top-` target | each of the 23 counters and ECC_LOG equal to the testbench's own count | equal in every test of `make test` |
| Every test of `make test` (model self-test, Scapy check, 10 unit tests, 84 top-level tests with the two-instance test) | `make test` | all pass | 96 of 96 passed in `make -j2 test` in a working tree, with the top-level model built before (35 min). The last clean-clone `.ci/run`, before the window FIFO drop tests and some others were added, passed 91 of 91 |
| Standard program, 2,400 Scapy packets, header maps against Scapy's dissection | `make top-scapy_std` | every map equal | 2,400 of 2,400 equal, every result equal to the model |
| Random legal programs over all twelve steps, five seeds of 3,000 random packets | `make top-random_prog_1` to `_5` | every result equal to the model | 15,000 packets, 0 differences |
| Header checksum, directed cases of the checksum program and of the standard program (Verification Plan, section 3.7) | `make top-cases_csum`, `top-cases_std_csum` | every result equal to the model | 47 and 18 packets, every result equal to the model |
| Header checksum, 800 Scapy packets of the standard program with valid and wrong IPv4 checksums | `make top-scapy_csum` | every map equal, CHECKSUM exactly where Scapy's verdict is wrong | 796 verdicts scored, 0 disagreements, 408 CHECKSUM results, every result equal to the model |
| Header checksum, random program of seed 174 with `csum_en` on some words, 3,000 random packets, half with valid checksums | `make top-random_csum` | every result equal to the model, at least 5% CHECKSUM and 5% made valid, each kind of last range (odd or even size, passing or failing, above 64) in at least 1% | 628 CHECKSUM, 582 packets made valid, last ranges odd and passing 264, odd and failing 442, even and passing 211, even and failing 87, above 64 in 141, 0 differences |
| Random programs, sizes and alignments with random ready stalls, two seeds of 6,000 packets | `make top-random_prog_bp`, `top-random_prog_bp_2` | every delivered result equal to the model, every loss during a stall | 4,651 and 4,688 delivered, every one of the 1,357 and 1,320 losses during a stall |
| The same stalls with packets parsed through all twelve steps, tunnel program and a deep random program, 6,000 packets each | `make top-tunnel12_bp`, `top-random_deep_bp` | as above, and step 11 entered by at least 40% and 25% of the delivered results | 5,064 and 4,937 delivered, step 11 entered by 3,890 (77%) and 4,354 (88%), every loss during a stall |
| Window FIFO drops beyond the contract, each drop predicted by the testbench: bursts that fill the FIFO and then carry 0 to 4 starts a beat in random segments, with ready high, under ready stalls, with `i_commit` strobes in beats of drops, and a long mixed run (Verification Plan, section 3.10) | `make top-wdrop_lanes`, `top-wdrop_bp`, `top-wdrop_commit`, `top-wdrop_long` | a window dropped exactly when the FIFO is full, no result for it, the loss in the next gap, CNT_WIN_DROP, WIN_DROP and INFLIGHT as the Interface Specification gives them, every kept packet parsed by the bank of its epoch | all four pass on the RTL of a7d5caa and of 5d6873e (registered drop report), with the same figures. 902, 1,021, 1,203 and 2,430 windows dropped, every one predicted, from start segments 1 to 7 and as the third or fourth window of a beat. CNT_WIN_DROP and CNT_STARTS include an event from five cycles after its beat, INFLIGHT counts a start from four cycles after its beat and never showed a packet dropped in its start beat. 9 to 40 s of CPU time each |
| Result rate after a stall (Interface Specification, section 4.1), in eight backpressure tests | `make top-resume_rate` and the tests of Verification Plan, section 3.4 | two results per cycle from the second ready-high cycle while two or more wait | 855 stalls ended with results waiting, 0 cycles short |
| RTL line and branch coverage (lcov, assertion code excluded) | `make coverage` | 90% | 96.3% of lines (1,691 of 1,756) and 93.2% of branches (4,624 of 4,962) on the design with the registered drop report, by `make -j2 coverage`. Before it, 96.2% of lines (1,669 of 1,735) and 93.1% of branches (4,568 of 4,908) in a clean-clone `.ci/run`. Most lines not reached are the bodies of the constant functions of nwl_secded_enc, nwl_secded_dec and nwl_check_crc, which run at elaboration |
| Cover points of the verification plan | `make coverage` | every listed point hit | 117 of 117 hit |
| Formal proofs (k-induction) of the window FIFO, result FIFO, dispatch, in-flight counts, the window FIFO contract, and of order, numbering, epoch stamps, table banks and table access across the block, the twelve-step chain and back with reset variants, the composition of the order links, and the SECDED chunk decoder for every single and double error of a free data word (Verification Plan, section 4) | `make formal` | proved | 16 proofs, all passed in a clean-clone `.ci/run` (496 s, three at a time beside the other phases). The longest task was the chain induction, 132 s of its 900 s limit. The SVA versions of eight of the harnesses pass in Verilator (`make formal-sim`) |
| Mutants | `make mutants` | 30 drawn, then rows drawn for each new unit, survivors tested or proved equivalent, at most two waived | 57 rows, 18 of them drawn for nwl_secded_enc, nwl_secded_dec, nwl_csum, nwl_cnt and the changed nwl_ucode, nwl_step, nwl_check, nwl_cfg and nwl_commit: 48 killed, 8 proved equivalent with `dsec`, 1 waived, in 1,015 s in a clean-clone `.ci/run`. M41 was placed by hand (a late step that follows the active bank). On the design with the registered drop report, `make mutants` with two jobs under a 4 GB memory limit killed 48 rows, proved 7 and waived 1, and M10 failed, because the limit stopped Yosys while it wrote the netlist of nwl_rx for the proof, in the full run and again when M10 was run alone |
| Run time of the whole CI flow on 8 cores, clean clone, `.ci/run` with an empty HOME | `make ci` | aim of 30 minutes | 28 min 34 s (12,749 s of CPU time) and, in a second run, 26 min 32 s (12,258 s) on this 8-core machine with nothing else running, every phase passing. In the first, mutants took 1,080 s, coverage 801 s, test 798 s and formal 544 s, side by side, and in the second 1,016 s, 674 s, 785 s and 538 s |

The synthesis figures below were measured by `make synth`, on ASAP7 at the
slow corner (WC) with a 3125 ps clock, before placement, with an ideal clock
and no wire delay. Inputs and outputs carry the port budget of the Interface
Specification, section 2.3. Every row comes from the current design.

| Unit | Target | Worst slack | Cells | Flop bits | SRAM macros | Macro bits | Flop share of bits |
|---|---|---|---|---|---|---|---|
| Whole design, nwl_top | `make synth` | +530.4 ps | 5,140,136 | 620,039 | 768 fakeram7_64x28, 132 fakeregfile_32x46 | 1,570,560 | 28.3% |
| nwl_stage, both engines, one of twelve | `make synth` | +530.4 ps | 415,840 | 50,395 | 64 fakeram7_64x28 | 114,688 | 30.5% |
| nwl_top without the stages | `make synth` | +675.8 ps | 150,056 | 15,299 | 132 fakeregfile_32x46 | 194,304 | 7.3% |
| nwl_rx with nwl_wfifo | `make synth SYN_TOP=nwl_rx` | +925.3 ps | 87,947 | 5,609 | 96 fakeregfile_32x46 | 141,312 | 3.8% |
| nwl_wfifo alone | `make synth SYN_TOP=nwl_wfifo` | +68.8 ps (see below) | 39,519 | 117 | 96 fakeregfile_32x46 | 141,312 | 0.1% |
| nwl_rx around nwl_wfifo as a black box | `make synth-part-unit SYN_TOP=nwl_rx SYN_BLACKBOXES=nwl_wfifo` | not timed, OpenSTA has no model of the box | 50,384, one of them the box | 5,492 | 0 | 0 | 100% |
| nwl_disp | `make synth SYN_TOP=nwl_disp` | +896.8 ps | 15,376 | 2,219 | 0 | 0 | 100% |
| nwl_out | `make synth SYN_TOP=nwl_out` | +496.4 ps | 31,515 | 4,943 | 36 fakeregfile_32x46 | 52,992 | 8.5% |
| nwl_cfg with nwl_cnt, nwl_commit and nwl_check | `make synth SYN_TOP=nwl_cfg` | +382.4 ps | 18,808 | 2,527 | 0 | 0 | 100% |
| nwl_check alone | `make synth SYN_TOP=nwl_check` | +949.5 ps | 6,914 | 773 | 0 | 0 | 100% |
| nwl_ucode, four 16 x 432 copies and 18 decoders | `make synth SYN_TOP=nwl_ucode` | +88.4 ps, with stage budgets on three inputs (see below) | 18,273 | 433 | 64 fakeram7_64x28 | 114,688 | 0.4% |
| nwl_tcam, 32 entries of both banks, both engines' match ports | `make synth SYN_TOP=nwl_tcam` | +425.5 ps, with stage budgets on five port groups | 43,534 | 5,663 | 0 | 0 | 100% |
| nwl_loc, one of 24 | `make synth SYN_TOP=nwl_loc` | +566.4 ps, with a stage budget on `o_region` (timed again by `make synth-sta`, see below) | 14,239 | 576 | 0 | 0 | 100% |
| nwl_ext, one engine's eight extractors | `make synth SYN_TOP=nwl_ext` | +439.7 ps | 20,332 | 416 | 0 | 0 | 100% |
| nwl_csum, one of 24 | `make synth SYN_TOP=nwl_csum` | +329.0 ps, with stage budgets on four port groups | 11,072 | 280 | 0 | 0 | 100% |
| nwl_alu, one of 24 | `make synth SYN_TOP=nwl_alu` | +269.1 ps, with stage budgets on three output groups (timed again by `make synth-sta`, see below) | 21,513 | 1,206 | 0 | 0 | 100% |
| nwl_key, one of 24 | `make synth SYN_TOP=nwl_key` | +164.5 ps, with stage budgets on four port groups | 65,914 | 3,633 | 0 | 0 | 100% |

Macro bits are the capacity of the macros, of which the window FIFO uses 16
of 32 rows and the microcode 16 of 64. The stages are one module, because the
step number is a strap input tied off by nwl_top, so the whole design is
synthesized in two runs, nwl_stage alone and nwl_top around it. The counts of
the whole design are the top's plus twelve times the stage's, read from the
two netlists.

The whole design is timed in thirteen OpenSTA runs, because one run linking
all twelve stage netlists would need about 22 GB, estimated from a run with
three of them (1.8 GB a stage), which the 24 GB machine cannot give it. Each of the twelve runs times the stage netlist alone
with its strap held at that stage's step number, as the tie cells hold it in
place, and with the port budget on the stage's own ports. The thirteenth links
nwl_top with the stage netlists of steps 0, 1 and 11 and an OpenSTA timing
model of the stage for the other nine, and times every top-level path and
every path that crosses a stage boundary. Its worst slack is +675.8 ps over
all endpoints, from the APB address to the registered read data of nwl_cfg,
and +2043.1 ps to +2600.1 ps on the ten boundary groups it reports (dispatch
into step 0, step to step, step 11 into nwl_out, table requests of the CMD
path and the check, and read data). The worst slack of the whole design,
+530.4 ps, is the same in all twelve stage runs and comes from the stage
input `i_ctx_valid` with its port budget to the enable pins of the microcode
macros, a path that inside the design starts at the dispatch register with
+2295.7 ps. The thirteen runs took 1,198 s of run time in all and at most
5.8 GB. Before SECDED and the checksum the stage had 387,491 cells, 49,777
flop bits and 56 macros with +594.3 ps. The SECDED store adds 8 macros per
stage, the decoders and encoders about 13,500 cells, and the checksum 11,072
cells and 280 flop bits per engine.

nwl_wfifo registers its drop counts and forms its gap carry, write pointer
and occupancy for every keep count. Alone it meets the port budget by +68.8
ps, on the path from `i_wr_valid` to the write enables of its register
files, which one gate drives unbuffered before placement. The port groups
were timed by `make synth-sta SYN_TOP=nwl_wfifo SYN_PORTS=unit`, and the
drop count outputs have +1152.0 ps. The report of the target lists only the
20 worst endpoints. OpenSTA run by hand with the same SDC and Liberty files
on the netlist of `make synth SYN_TOP=nwl_wfifo` gives +503.0 ps at the gap
carry register, +714.8 ps at the occupancy and +754.9 ps at the drop count
registers. With the drop counts combinational from the write lanes, the
unit failed by -1335.5 ps to `o_drop_dec` and `o_drop_count` and by -122.2
ps to the gap carry register. nwl_rx adds the registered drops to its
events at its ports in the same cycle as before, and `o_inflight_dec`,
which now has an adder behind its flops, has +1067.8 ps (`make synth-sta
SYN_TOP=nwl_rx SYN_PORTS=unit`).

Four step units fail the 60% port budget when synthesized alone, on ports
that inside a step meet the step logic or another unit rather than the
block boundary. nwl_ucode fails from its configuration request inputs to
the macro address pins, and nwl_tcam, nwl_csum and nwl_key on paths from an
input to an output in cycle 8 (nwl_csum also from `i_region` to its pass
bits). Those 16 port groups, and the four outputs of nwl_loc and nwl_alu
that drive four of their inputs, take maximum and minimum delays from the
timing of the stage, which `syn/nwl_top.sdc` applies by design name (Design
Description, section 4.3). Every other port keeps the 60% and 10% budget. The stage figures come from
`make synth SYN_TOP=nwl_stage SYN_KEEP_HIER=1`, which keeps the units as
hierarchy (426,790 cells, 50,578 flop bits, +525.5 ps at every strap value,
1,131 s and 1.7 GB on one core), and from its twelve timing runs, which
report the port groups of every unit (`make synth-sta SYN_TOP=nwl_stage
SYN_KEEP_HIER=1 SYN_STA_JOBS=2 SYN_THREADS=1`, 88 to 115 s and 2.0 GB
each, two at a time).

The step units alone are given in the following table, before and after the
stage budgets, each measured by `make synth SYN_TOP=<unit>` on the current
design on one core, two runs side by side. The port groups with their slack are written to
`build/syn/<unit>/sta/ports.txt` by the same target. The flow's synthesis
does not read the port delays of the SDC, and every netlist after was the
same as before. The outputs of nwl_loc and nwl_alu took their stage budgets
later, and their rows with them were measured by `make synth-sta
SYN_TOP=<unit> SYN_PORTS=unit` on the same netlists (OpenSTA 8.6 and
7.0 s, 0.2 GB each). The same target gave nwl_tcam, nwl_csum and nwl_key
their figures of the table again.

| Unit | Port groups with stage budgets | WNS, TNS with 60% budgets | WNS, TNS with stage budgets | Worst path with stage budgets | Run time, peak memory |
|---|---|---|---|---|---|
| nwl_ucode | `i_cfg_bank`, `i_cfg_en`, `i_cfg_write` | -134.1 ps, -16,830.2 ps | +88.4 ps, 0 | macro read to `o_rd_ecc_uncorrectable`, 60% budget | 68 s, 0.2 GB |
| nwl_tcam | `i_bank`, `i_key`, `o_action`, `o_hit`, `o_next_index` | -1259.5 ps, -17,475.3 ps | +425.5 ps, 0 | `i_key` to `o_action` | 142 s, 0.6 GB |
| nwl_csum | `i_region`, `i_size`, `o_pass`, `o_touch_unavail` | -1007.0 ps, -22,288.7 ps | +329.0 ps, 0 | `i_size` to `o_touch_unavail`, `i_region` +509.6 ps | 21 s, 0.2 GB |
| nwl_key | `i_apply`, `i_key`, `i_result`, `o_key` | -1007.4 ps, -513,721.0 ps | +164.5 ps, 0 | `i_apply` to `o_key` | 139 s, 0.3 GB |
| nwl_loc | `o_region` | +566.4 ps, 0 | +566.4 ps, 0 | `i_region_off` to the region register, `o_region` +685.6 ps | 27 s, 0.2 GB |
| nwl_ext | none | +439.7 ps, 0 | +439.7 ps, 0 | `i_ext` to the slice register | 105 s, 0.6 GB |
| nwl_alu | `o_result`, `o_select`, `o_size` | +755.9 ps, 0 | +269.1 ps, 0 | result register to `o_select` | 67 s, 0.2 GB |

The extractor registers only the 47-bit slice of the shifted region that can
hold its field, chosen by the upper bits of the field end, where it
registered the whole 544-bit stream before. This took the stage from 475,213
cells and 57,985 flop bits to 387,491 and 49,777, and nwl_ext alone from
61,808 cells and 4,528 flop bits to 20,332 and 416 (`make synth
SYN_TOP=nwl_ext`, before and after). The flop bits of one step by group are
in the Design Description, section 3.3.

`make synth SYN_TOP=nwl_stage` times the stage once per strap value, as the
whole-design run does, and the whole-design run gave +530.4 ps at every
strap value. The SDC refers the port budget to a virtual clock that
carries 500 ps of source latency for the clock tree of the logic outside the
unit, and gives `i_clk` the same ideal latency until its own tree replaces
it, so the figures before placement are those of a budget from the ideal
clock (Interface Specification, section 2.3).

## Physical layout

`make pnr` lays out the units one by one, since the stages alone are about
475,000 cells each. It runs the stock OpenROAD flow on ASAP7 from
`syn/config.mk` and `syn/nwl_top.sdc`, at the WC and BC corners, at 320 MHz
with the port budget of the Interface Specification, section 2.3, as separate
minimum and maximum delays on every port. The units are nwl_cfg, nwl_disp,
nwl_out, nwl_rx in two parts (nwl_wfifo, then nwl_rx around it), and
nwl_alu, nwl_loc, nwl_csum, nwl_ucode and nwl_ext of a step at full size,
and nwl_key and nwl_tcam at a reduced size.

A unit with more than 40,000 cells alone is laid out at a reduced size, set
by its own parameters in `syn/config.mk` and taken only by `make pnr`. The
parameters exist only for layout. Their defaults are the sizes of the design,
every instance in the design keeps them, and the limits of the Design
Description, section 5, are unchanged. The reduced unit holds the same logic
per entry, write and key byte as the full one. The reduced sizes are given in
the following table.

| Unit | Cells, full size | Parameters for layout | Cells, reduced |
|---|---|---|---|
| nwl_tcam | 43,534 | `ENTRY_COUNT` 16 of 32 transition entries | 21,995 |
| nwl_key | 65,914 | `WRITE_COUNT` 2 of 4 key writes, `LANE_COUNT` 16 of 64 key bytes | 19,450 |

The cell counts were measured by `make synth SYN_TOP=<unit>` and, reduced,
with `SYN_PARAMS` set to the parameters of the table. Both full-size counts
are the same as before the parameters were added. In nwl_key the key writes
and the key bytes both scale the cells, at about 6,100 cells per write,
180 per key byte and 114 per write and key byte, so neither alone reaches
25,000 cells without cutting into the 16-byte copy chunk of a write (8 key
bytes and 4 writes give 24,806 cells, but drop half of every chunk).

`syn/pnr_report.py` reads the flow's reports and fails a unit on an unrouted
net, a router DRC violation, negative setup or hold slack at either corner,
or a missing report. The figures below were measured by `make pnr
PNR_UNITS=<unit>` (or stopped where the table says). The nwl_alu run was
made before the SDC clock latency rule. The nwl_cfg, nwl_disp and nwl_out
rows are from the current design and SDC, and the nwl_wfifo and nwl_rx rows
from the current SDC and the design before the window FIFO registered its
drop counts. nwl_out was measured by
`make pnr-nwl_out`
followed by `make pnr-nwl_out PNR_RESUME=1`, nwl_disp by `make pnr-nwl_disp`
followed by `make pnr-nwl_disp PNR_RESUME=1` from clock tree synthesis, both
reported by `syn/pnr_report.py`. The nwl_wfifo figures come from the
flow's own metrics after global route in `make pnr-nwl_wfifo PNR_GOAL=grt
PNR_CORES=2`, resumed with `PNR_RESUME=1` after the global route capacity
adjustment of `syn/config.mk` was lowered, the worst of the two corners,
since it did not reach the end of the flow (see Known issues). nwl_rx
around the block was run by `make pnr-nwl_rx PNR_GOAL=grt PNR_CORES=2` and
measured by `make pnr-grt-corners-nwl_rx`. nwl_cfg was measured by `make
pnr-nwl_cfg PNR_CORES=3`, whose detailed routing was stopped by its 6.5 GiB
memory
limit, followed by `make pnr-nwl_cfg PNR_CORES=3 PNR_RESUME=1` from global
route under 10 GiB, and reported by `syn/pnr_report.py`.
The nwl_ext figures come from the flow's global route metrics, under the
current SDC with the budgets inside a step. nwl_ext was
run by `make pnr-nwl_ext` on 2 cores, its detailed route resumed once with
`PNR_RESUME=1`, and run again with the 40 ps setup margin that
`syn/config.mk` now sets (given on the command line for that run), to global
route with `PNR_GOAL=grt` on 2 cores and then with `PNR_RESUME=1` on 4
cores. nwl_key and nwl_tcam were laid out with the clock delay chain and
margins of `syn/config.mk` (see Clock latency of the port budgets).
nwl_loc was laid out by `make pnr-nwl_loc PNR_CORES=2` under a 7 GB
memory limit, which stopped its detailed route, and `make pnr-nwl_loc
PNR_CORES=3 PNR_RESUME=1` under 11 GiB, and reported by `make pnr-report
PNR_UNITS=nwl_loc`. nwl_csum and nwl_tcam were laid out on the current design and SDC, each in
one run of `make pnr-<unit> PNR_CORES=2` under a 7 GB memory limit, and
nwl_key in two, `make pnr-nwl_key PNR_GOAL=grt PNR_CORES=2` and `make
pnr-nwl_key PNR_RESUME=1 PNR_CORES=2` under 8 GB. All three were reported
by `make pnr-report PNR_UNITS=<unit>`. nwl_alu was run by `make
pnr-nwl_alu PNR_CORES=2` under an 8 GiB memory limit, and its figures come
from the flow's metrics after global route and the router's log. nwl_ucode was laid out in one run of `make pnr-nwl_ucode
PNR_CORES=3` under a 6.5 GiB memory limit, with the detailed router's
coarser GCells, and its figures come from `make pnr-report
PNR_UNITS=nwl_ucode`.

| Unit | Cells | Routed, DRC | WC setup, hold | BC setup, hold | Result |
|---|---|---|---|---|---|
| nwl_cfg | 21,882 with 786 hold buffers, 55.9% utilization | every net, 0 | +5.0 ps, +98.1 ps | +355.8 ps, +21.2 ps | Pass, on the current design and SDC, third attempt, resumed from global route. 32 min for the resumed run on 3 cores, of which 30.7 min of detailed routing (peak 7.2 GiB) |
| nwl_disp | 22,713 with 2,400 hold buffers, 15.8% utilization | every net, 0 | +202.0 ps, +101.1 ps | +454.0 ps, +5.3 ps | Pass, on the current design and SDC, second attempt, resumed from placement (see Known issues) |
| nwl_out | 41,020 with 5,421 hold buffers, and 36 macros, 32.0% utilization | every net, 0 | +170.6 ps, +103.7 ps | +521.3 ps, +22.4 ps | Pass, on the current design and SDC, in a run resumed from global route (see Known issues) |
| nwl_wfifo | 57,934 standard cell instances with tap cells and 28 hold buffers, and 96 macros, 58.1% utilization | global route without overflow, detailed route not run | +3.3 ps setup after global route, worst of both corners, from `i_wr_valid` to a register file write enable | -0.4 ps hold after global route, at BC, from the read pointer to a register file macro | Not completed, on the design with the registered drop counts and the platform's power grid, before `syn/nwl_wfifo_pdn.tcl` (see Known issues). 19 min to clock tree synthesis on 2 cores. Global routing ended after 1 h 31 min with 3 GCells of overflow at the platform's capacity adjustment of 0.25, and took 15 min at 0.20 (peak 2.0 GB) |
| nwl_rx around nwl_wfifo | 64,168 standard cell instances with tap cells and 3,427 hold buffers, and the nwl_wfifo block, 31.2% utilization | global route without overflow after 8 extra iterations, detailed route not run | +80.3 ps, +70.1 ps after global route | +318.2 ps, +0.3 ps after global route | Meets timing after global route, from an interim abstract of nwl_wfifo, not completed (see Known issues). 55 min to global route on 2 cores (peak 3.6 GB) |
| nwl_alu, before the SDC clock latency rule | 20,511, 30.1% utilization | every net, 0 | +471.5 ps, +63.3 ps | +863.2 ps, +30.1 ps | Pass, second attempt, 2 h 53 min on 2 cores |
| nwl_alu | 22,924 with 93 hold buffers, 31.2% utilization | global route without overflow. Detailed route stopped by its 8 GiB memory limit at 40 percent of its seventh iteration, with 3 violations left | +25.2 ps after global route, on `o_size` | hold +0.6 ps after global route, on `o_size` | Not completed, on the current design and SDC (see Known issues). 14 min to global route and 2 h 39 min of detailed routing on 2 cores |
| nwl_ext, first attempt | 20,199 with 208 hold and 128 setup buffers, 31.0% utilization | global route without overflow. Detailed route stopped twice by memory, with 3,434 violations left after its second iteration | -8.4 ps after global route, on inputs to the slice registers | hold +50.1 ps after global route | Fails setup after global route. 17 min to global route, then 10 and 67 min of detailed route, 7.4 GB at most |
| nwl_ext, 40 ps setup margin | 20,350 with 217 hold and 202 setup buffers, 31.3% utilization | global route without overflow, detailed route not completed | +32.7 ps after global route | hold +50.1 ps after global route | Meets timing after global route, not completed (see Known issues). 16 min to global route on 2 cores, 8.1 GB at most in detailed route on 4 cores |
| nwl_tcam, 16 of 32 entries | 21,409 with 74 hold buffers and a 10-buffer clock delay chain, 31.0% utilization | every net, 0 | +113.7 ps, +103.3 ps | +596.8 ps, -3.0 ps (total -10.4 ps) | Fails hold at BC on `o_next_index`, on the current design and SDC (see Known issues). 2 h 44 min on 2 cores, of which 2 h 26 min of detailed routing (peak 5.0 GB), router violations 7,123, 1,051, 905, 20 and 0 |
| nwl_key, 2 of 4 writes, 16 of 64 key bytes | 21,360 with 1,777 hold buffers and a 10-buffer clock delay chain, 33.1% utilization | every net, 0 | +74.4 ps, +94.4 ps | +226.9 ps, +2.5 ps | Pass, on the current design and SDC. 25 min to global route on 2 cores, then 65 min, of which 63 min of detailed routing (peak 4.6 GB), router violations 5,929, 660, 585, 8 and 0 |
| nwl_csum | 12,754 with 1,222 hold buffers, 33.6% utilization | every net, 0 | +16.4 ps, +93.2 ps | +382.3 ps, +29.5 ps | Pass, on the current design and SDC, with `i_region` at 783.6 ps. 53 min on 2 cores, of which 37 min of detailed routing (peak 4.5 GB), router violations 2,045, 190, 65 and 0 |
| nwl_loc | 15,472 with 214 hold buffers and a 22-buffer clock delay chain, 43.8% utilization | every net, 0 | +205.7 ps, +92.1 ps | +628.0 ps, +21.4 ps | Pass, on the current design and SDC, fourth attempt (see Known issues). 18 min to global route on 2 cores, then 50 min on 3 cores resumed from global route, of which 49 min of detailed routing (peak 8.5 GB) |
| nwl_ucode | 20,817 with 11 hold buffers, and 64 macros, 50.7% utilization | every net, 0 | +171.3 ps, +100.7 ps | +526.5 ps, +31.9 ps | Pass, on the current design and SDC, after two attempts stopped by memory in detailed routing. 38.5 min on 3 cores, of which 31 min of detailed routing (peak 4.9 GiB) |

nwl_rx is laid out in two parts, because flat its detailed router needed
more than 12 GB. nwl_wfifo, the window FIFO with its 96 register file
macros, is laid out alone on a 160 um die, and the flow's generate_abstract
step writes its LEF and a Liberty timing model per corner. `make pnr` lays
out nwl_wfifo first for this reason. nwl_rx is then synthesized with
nwl_wfifo as a black box and laid out on a 380 by 290 um die. The block is
placed next to the right edge, where its read data pins face the window
outputs of nwl_rx, and the bus comes in on the left edge
(`syn/nwl_rx_pins.tcl`). The block's write data pins are on its left, bottom
and top edges, each next to the macro bands that store those entry bits
(`syn/nwl_wfifo_pins.tcl`). The cells of nwl_rx are placed left of the
block, and the strips above and below it carry the wires to its bottom and
top pins. The strips are blocked in global placement and the blockages are
made soft afterwards (`syn/nwl_rx_soft_blockages.tcl`), so that the port,
repeater and hold buffers of the later steps can be placed there.

The abstract obstructs the whole block on every layer that the block uses,
M1 to M8, so nwl_rx routes around it. Neither part routes signals above M7.
The block's supply pins are the M8 straps of its own grid
(`syn/nwl_wfifo_pdn.tcl`), which the M9 straps of nwl_rx cross and connect
to (`syn/nwl_rx_pdn.tcl`). Both parts are routed in detail with GCells twice
the size that the global router uses (`syn/pnr_drt_gcell.tcl`), with which
the detailed router of nwl_wfifo held 5.2 GB at half of its first
iteration, where with the global router's GCells it had passed 8 GB at a
fifth.

Synthesized alone on the current design (`make synth SYN_TOP=<unit>`, see
Measured results), nwl_loc has 14,239 cells, nwl_ext 20,332, nwl_key
65,914, nwl_alu 21,513, nwl_tcam 43,534, nwl_csum 11,072 and nwl_ucode
18,273 with 64 fakeram7_64x28. nwl_key and nwl_tcam are laid out at the
reduced sizes above, and the others whole.

The gate-level checks take the synthesized netlists of nwl_rx, nwl_disp,
nwl_out and nwl_cfg unless `GATE_FINAL` names units whose final netlist of
`make pnr` replaces them, read from `GATE_PNR_ROOT/<unit>` (`build/pnr` by
default). Besides the four units these can be nwl_wfifo, around which nwl_rx
is then synthesized as a black box, and the step units laid out at their
specified size (nwl_loc, nwl_ext, nwl_csum, nwl_ucode and nwl_alu), which
replace their RTL in every step in `make gate-sim` and in stage 0 in `make
gate-reset` (Verification Plan, section 8). `make gate-csum` runs the unit
test of nwl_csum on its synthesized or final netlist. The runs below were
made on the design before the window FIFO registered its drop counts,
except the first row, which repeats the runs on the synthesized netlists on
the current design, and the row of nwl_loc.

Verilator 5.052 lets a flop of the platform's cell models load the value of
the same clock edge from the flop that drives it, because the models are
built on sequential UDPs that it turns into unordered processes with blocking
writes. The Verilator builds therefore take every flop and latch from models
that Yosys writes from the platform's Liberty file, and Icarus keeps the
platform's models. `make gate-cells` runs a ten-stage pipeline of the flops
that synthesis places. It passed in Verilator with the Liberty models and in
Icarus with the platform's models, and in Verilator with the platform's
models it failed all 189 checks, as it must (Verification Plan, section 8.5).

The runs are listed in the table below, each on 2 cores (`TOP_NPROC=2`,
`-j2`) under a 6 GB memory limit, on a machine that other jobs kept at a
load average of about 13. The last row was run before the Liberty flop
models, with the platform's models in Verilator, on a final netlist of
nwl_csum laid out with the earlier budget of `i_region`.

| Netlists | `make gate-sim` (`top-cases_std`) | `make gate-reset` | `make gate-csum` |
|---|---|---|---|
| Synthesized nwl_rx, nwl_disp, nwl_out and nwl_cfg, no `GATE_FINAL`, on the design with the registered drop counts | Pass. 107 packets, 0 lost, latency 105 to 106 cycles, every result equal to the model. 16 min with the synthesis of the four units (peak 4.6 GB), run 4 s | Pass after 312 cycles with the ignored inputs at zero and at X, and the run without reset failed as it must. Build 264 s (3.7 GB), runs 40 s and 40 s (1.4 GB) | Not run |
| Synthesized nwl_rx, nwl_disp, nwl_out and nwl_cfg, no `GATE_FINAL` | Pass. 107 packets, 0 lost, latency 105 to 106 cycles, every result equal to the model. Build 833 s (peak 3.3 GB), run 4 s | Pass after 312 cycles with the ignored inputs at zero and at X, and the run without reset failed as it must. Build 468 s (3.7 GB), runs 41 s and 45 s (1.4 GB) | Pass on the synthesized nwl_csum, 46,448 checks, 0 errors. Build 50 s (0.35 GB) |
| Final nwl_csum (`GATE_FINAL=nwl_csum`, laid out on the current design and SDC), the four units synthesized | Pass. 107 packets, 0 lost, latency 105 to 106 cycles, every result equal to the model. Build 1,152 s (3.3 GB), run 5 s | Pass after 312 cycles with the ignored inputs at zero and at X, nwl_csum final in stage 0, and the run without reset failed as it must. Build 319 s (4.0 GB), runs 58 s and 41 s (1.5 GB) | Pass on the final nwl_csum, 46,448 checks, 0 errors. Build 47 s (0.35 GB) |
| Final nwl_loc (`GATE_FINAL=nwl_loc`, laid out on the current design and SDC), the four units synthesized, on the design with the registered drop counts | Pass. 107 packets, 0 lost, latency 105 to 106 cycles, every result equal to the model. Build 617 s (3.4 GB), run 4 s | Pass after 312 cycles with the ignored inputs at zero and at X, nwl_loc final in stage 0, and the run without reset failed as it must. Build 165 s (4.0 GB), runs 36 s and 39 s (1.5 GB) | Not a target for nwl_loc |
| An earlier final nwl_csum (`GATE_FINAL=nwl_csum`), the four units synthesized, platform's flop models in Verilator | Fail. 107 packets, 0 lost, latency 105 to 106 cycles, 192 errors: IPv4 packets end at step 1 with TRUNCATED or CHECKSUM where the model does not. Build 1,002 s (4.1 GB), run 30 s | Pass after 312 cycles, nwl_csum final in stage 0. Build 151 s (4.0 GB), runs 37 s and 38 s (1.5 GB) | Not a target then. The unit test built by hand failed 27,590 of 46,448 checks on this netlist and on the synthesized one |

The earlier nwl_csum failure came from the platform's model of the flop
`DFFHQx4_ASAP7_75t_R` in Verilator, not from the netlist or the layout. Yosys
proved the synthesized netlist equivalent to a Yosys netlist of the RTL, and
the unit test passed on that netlist and the earlier final one with that one
model taken from the Liberty file. Built by hand with the platform's models,
the unit test fails 27,590 of its 46,448 checks on the synthesized netlist
of the current design and on its final netlist alike, and `make gate-csum`
passes all of them on both. With the synthesized nwl_csum standing in for a
final one, `make gate-sim GATE_FINAL=nwl_csum` also passed (build 1,172 s,
3.3 GB). These are the same netlists on which the platform's models fail.

The final netlists of nwl_cfg and nwl_ucode from their passing layouts and
any final netlist of nwl_ext were not at hand for these runs, and the
layouts of nwl_loc, nwl_alu and nwl_wfifo were still routing, so the
gate-level checks have not run on the final netlists of these units. The layout of nwl_wfifo was made from its own branch, with
a registered drop report that changes nwl_rx as well, so its final netlist
must be checked against that RTL and not against this design.

## Known issues

| Item | Reason |
|---|---|
| Release number | Not claimed. Every feature of the three releases is built and the simulation targets are met, but not every unit passes `make pnr`. nwl_cfg, nwl_disp, nwl_out, nwl_loc, nwl_csum, nwl_ucode and nwl_key (at its reduced size) pass on the current design and SDC. Missing are nwl_rx in two parts (nwl_wfifo, with its drop counts now registered, is routed only globally, with -0.4 ps of hold slack, and not yet with the power grid that nwl_rx connects to, and nwl_rx around it is routed only globally, from an interim abstract), nwl_alu on the current SDC (stopped in detailed routing by memory in its seventh iteration with 3 violations), nwl_tcam (routed, fails BC hold by 3.0 ps), nwl_ext (stopped in detailed routing by memory in earlier attempts and not run again), and the gate-level checks on the final netlists of every unit laid out (they pass for nwl_csum and nwl_loc, and no other final netlist has been run). A release needs every unit to pass. |
| Composition of the order and numbering proofs | The in-order and no-duplicate properties are proved link by link. `formal-join` checks by k-induction that the statements the link proofs assert give the numbering rule, order and no duplicate at the result port, but it checks the link statements and not the RTL, and one step of its argument is made by hand: that following one chosen pair of entries finds the first break of the rule. The chain and out proofs take the sequence numbers as free values, so join applies their statements to the real numbers as proved. Epochs are not part of join. |
| Window FIFO share in the in-flight proof | `formal-front` counts the windows of each bank in the window FIFO with a harness counter and proves a chain of per-slot tags that ties it to the bank bit of every valid slot. That the chain sums to the counter is argued and not checked by a tool: a direct check by k-induction was stopped undecided after 25 minutes, and a stateless check of the sum alone after about 5 minutes each with Bitwuzla and with ABC pdr. |
| Reset in the twelve-step chain proof | `formal-back_reset12` proves the back properties over all twelve steps with reset free in every cycle, and front takes the bounds of back only from the second cycle on, as back asserts them. `formal-chain` runs all twelve steps with reset in the first cycle only, and reset in any cycle is proved for chain over two steps by `formal-chain_reset`. That twelve steps add no new chain state after a reset is argued by hand (Verification Plan, section 4.2): a chain task over twelve steps with reset free was stopped undecided after 22 minutes of induction. |
| Formal simulation | `make formal-sim` runs the SVA versions of the wfifo, out, disp, cfg, access, stamp, contract and lag checks in Verilator, in two testbenches with one seed, as a phase of `make ci`. The chain, front, back and join harnesses are not simulated: with the step datapath units the back harness alone verilates to 179 MB of C++, and stubs would trip the assertions of nwl_step on random microcode. The cfg harness reads zero from its tables, and the lag harness takes a testbench model of nwl_cfg. The SECDED proof has no run in `make formal-sim`. Its properties are immediate assertions on a combinational decoder, and `unit-secded` checks the same outcomes in Verilator for every single and double error of 50 data words. |
| Several-instance builds | Verilator 5.052 refuses a hierarchical block under `--timing` when it holds delays, and the `##` delays of the nwl_top assertions count. `dv/tb/multi_build.sh` therefore verilates the nwl_top block with `--no-timing` after accepting that one error from Verilator's own run, and its assertions are still compiled in. The cover points of `nwl_cover.sv` bind into nwl_top and are left out of these builds. The check that every instance parses one version after a recovery uses the testbench's record of what it wrote, backed by the model compare of every result in its epoch. |
| ECC_LOG clearing under errors | A clearing write that meets a stream of errors is checked only by its outcome, a log that holds an error of the flipped word. The Interface Specification does not give the cycle in which the log takes a traffic error relative to the read, so the top-level tests cannot tell whether an error in the exact cycle of the write was kept. `unit-cfg` checks that rule on nwl_cnt's inputs. |
| Window FIFO drop order | The Interface Specification states that a window is dropped at a full window FIFO, but not which windows of a beat are dropped when the FIFO has room for only some of them. The tests of the Verification Plan, section 3.10, expect the older windows of the beat to be kept, as the RTL does. A copy of the reference that keeps the younger ones failed `top-wdrop_lanes` at its first drop. Another choice would fail these tests without breaking the specification as written. |
| INFLIGHT and counters under window FIFO drops | The specification gives no time for INFLIGHT to follow a drop or an exit from the last step. The drop tests let a dropped packet be counted until STAMP_LAG cycles after its drop beat, and a kept packet from two cycles before to two cycles after its exit, margins of the testbench's own. The counter bounds under traffic rest on the receive timing of the Design Description (four cycles from the completion beat to the window FIFO read, numbering in the cycle after the beat). CNT_START_DROP, CNT_RX_BREAK, CNT_RES_DROP and IRQ_STATUS are compared only once the traffic has stopped. The testbench enters a packet into its in-flight account when its window completes, so a packet whose window is still open is missing from the upper bound of a read. That can only fail a read wrongly, and no run did. |
| Engine of a packet in the ECC tests | The testbench gives a packet the engine of its dispatch order since reset modulo 2 and does not follow window FIFO drops, which the ECC tests do not make. |
| Checksum verdicts | Scapy's verdict and the C model both take a plain ones' complement sum, so a misreading of the Programming Reference that both share would not be found by `top-scapy_csum`. Directed cases with checksum fields 0x0000 and 0xFFFF cover the corner where the two forms differ. Odd checksum sizes and sizes above 64 are counted in the random test's figures but have no cover point. |
| Checksum power | nwl_csum computes the pass bits of every size for every packet, also when `csum_en` is clear, and nothing gates it. |
| Port budgets inside a step | With the 60% port budget on every port, `make synth SYN_TOP=nwl_ucode` fails by -134.1 ps, `nwl_tcam` by -1259.5 ps, `nwl_csum` by -1007.0 ps and `nwl_key` by -1007.4 ps, on ports that connect inside a step. Those 16 port groups now take their budgets from the stage timing, and all four units meet timing alone (see Measured results). The budgets are figures of the present netlist and must be measured again after a change of a step unit or of the step logic. Four of the inputs are driven straight from nwl_loc or nwl_alu: `i_region` of nwl_csum by `o_region`, `i_size` of nwl_csum by `o_size`, `i_result` of nwl_key by `o_result` and `i_key` of nwl_tcam by `o_select`. Each of these outputs takes 3125 ps less the budget of the input it drives, so that the two sides of every boundary inside a step add to at most one period, and the inputs of both units keep 60%, since no input reaches these outputs. On the present netlists `make synth-sta SYN_TOP=<unit> SYN_PORTS=unit` gives +566.4 ps for nwl_loc (+685.6 ps on `o_region`), +269.1 ps for nwl_alu (on `o_select`), +329.0 ps for nwl_csum, +164.5 ps for nwl_key and +425.5 ps for nwl_tcam. The minimum delays of these ports (8.5 to 240 ps) also come from the stage and are below the 10% budget, except at `o_select`, which keeps 10%. In layout an output minimum below 10% costs hold buffers, because of the clock latency of the port budgets (see that row and Layout of nwl_loc). The boundary of `o_region` and `i_region` is split at the middle of its slack (Design Description, section 4.3), because with the proportional share nwl_loc alone had a window of 222 ps between the hold and setup checks of `o_region`, which leaves straight from flops, and no hold repair could meet both. This tightened `i_region` of nwl_csum from 214.1 ps to 783.6 ps, and nwl_csum passes `make pnr` with it (see Physical layout). |
| Clock period in synthesis | The flow reads the clock period for ABC from the SDC with a pattern that expects a number after `-period` or a `clk_period` variable. `syn/nwl_top.sdc` gives `-period $clock_period`, so the period file of every `make synth` run is empty and ABC maps without a delay target. Synthesis therefore reads nothing from the SDC, which is why the netlists of the step units did not change with the stage budgets. Setting `ABC_CLOCK_PERIOD_IN_PS` in `syn/config.mk` would change every netlist and every synthesis figure, and has not been tried. |
| Whole-design timing in one run | The whole design is timed in thirteen OpenSTA runs (see Measured results), not in one run over all twelve stage netlists, which would need about 22 GB. Nine stages are represented by a timing model in the run that times the stage boundaries, and the stage runs keep the port budget on the stage ports. |
| Layout of nwl_cfg | Passes `make pnr` on the current nwl_cfg, which has taken the counter unit, the ECC interrupts and log and the CMD read change (table above), with 5.0 ps of WC setup slack, on the third attempt. The detailed router now uses GCells twice the size of the global router's (`syn/pnr_drt_gcell.tcl`). In the first run with them, on 3 cores under a 6.5 GiB limit, the violations after each iteration were 6,307, 992, 931, 43, 3 and 3, and the limit stopped it in the sixth iteration after 29.7 min. Resumed from global route under 10 GiB, the router ended with 0 violations after the seventh iteration and held at most 7.2 GiB. Two runs of `make pnr-nwl_cfg PNR_CORES=2`, each under a 6 GiB memory limit, were stopped by that limit in detailed routing. The first, at 40 percent core utilization on an 84 um die, was stopped after 31 minutes at 80 percent of the first router iteration, with 3,007 violations and 5.82 GiB in use by the router. Its global route repair had left the WC setup slack at +2.6 ps, on a path from `i_ecc_evt` to the ECC log of nwl_cnt. `syn/config.mk` now repairs the setup of nwl_cfg to 30 ps of slack (SETUP_SLACK_MARGIN) and fills its core to 50 percent, which gives a 75.6 um die. In the second run clock tree synthesis added 405 hold buffers and the global route repair 381, and after global route the setup slack was +30.3 ps and the hold slack +49.7 ps. The router ended its first iteration with 5,570 violations (2,229 of them end-of-line keep-out on M2) at a peak of 5.64 GiB, and was stopped at 20 percent of the second, 33 minutes after the start. The router holds the workers of a checkerboard batch until the batch ends, and its memory rose with every worker finished in the first batch, from 0.9 GiB to 4.4 GiB. The smaller die lowered it by only about 6 percent, so detailed routing needs a larger limit. Before these features nwl_cfg passed `make pnr` (17,277 cells, WC setup +81.6 ps, BC hold +21.4 ps) after its hold was repaired to 50 ps (HOLD_SLACK_MARGIN) and the flow resumed from clock tree synthesis. |
| Layout of nwl_disp | Passes `make pnr` on the current design and SDC (table above), on a 130 um die with its 6,094 pins one track apart. The first attempt routed with 0 violations but failed hold at BC by 7.7 ps (total -2,617 ps) on outputs driven straight from flops, because the routed clock tree at BC was about 60 ps faster than the estimate that clock tree synthesis and the global route repair had used. `syn/config.mk` now repairs the hold of nwl_disp to 50 ps of slack (HOLD_SLACK_MARGIN), which added 2,400 hold buffers after global route, and the flow was resumed from clock tree synthesis. The resumed run took 2 h 8 min on 3 cores, of which detailed routing took 1 h 26 min with a peak of 10.8 GB. The two earlier attempts, on the design and SDC before the second release, were stopped in detailed routing, at 13.9 GB on a 170 um die and after one iteration on a 130 um die. |
| Layout of nwl_out | Passes `make pnr` on the current design and SDC (table above), after three attempts on the design before the RAM read data change and the skid register change. With the SDC clock latency rule, clock tree synthesis added 5,421 hold buffers in place of 8,555. They sit on the paths into the register file macros, whose clock pins are reached about 117 ps before the registers. The detailed router needs about 16 GB: the first run was stopped by the kernel at a 12 GB limit, and the flow was resumed from global route with `PNR_RESUME=1` under a 20 GB limit. The resumed run took 2 h 29 min on 2 cores, including a 41-minute pause, and routed with 0 violations in its eighth iteration, after 10,868, 1,289 and 750 in the first three. |
| Layout of nwl_rx | Not completed. Flat, `make pnr-nwl_rx PNR_GOAL=grt` placed and routed it globally without overflow in 2 h 46 min on 2 cores (peak 3.3 GB, WC setup +385.3 ps and BC hold -0.5 ps after global route), but its detailed router reached only 10% of its first iteration in 22 minutes at 9.9 GB on 3 cores, and an earlier attempt was stopped at 12 GiB. It is now laid out in two parts (see Physical layout), each on 2 cores under an 8 GB limit. nwl_wfifo was placed and routed globally without overflow in 59 min with a peak of 1.8 GB, 25 min of it in global routing, which needed 24 extra iterations. Its detailed router, with the global router's 0.57 um GCells, passed 8 GB at a fifth of its first iteration (7.2 GB at 20% after 5 min) and was stopped by the limit. With GCells twice as large it held 5.2 GB at half of that iteration, with 3,439 violations after 39 min, and was then stopped by the kernel at 6.1 GB when the machine as a whole ran out of memory. At that rate the first iteration alone takes about 80 min, and no third attempt has been made. In that layout nwl_wfifo also failed setup after global route by -1442.0 ps on the paths from its write lanes to its drop counts, which were combinational, so that two 60% port budgets could not both be met, and by -471.8 ps from `i_wr_valid` to its gap carry register. Its register-to-register paths needed 1,661 ps. The drop counts are now registered, and the gap carry, write pointer and occupancy are formed for every keep count and then selected. Before placement the unit now meets the port budget by +68.8 ps, with +503.0 ps at the gap carry register (see Measured results). The gap carry path lost 349.6 ps from synthesis to global route in the earlier layout, and the path from `i_wr_valid` to the register file write enables, now the worst, has less margin than that, so a pass alone is not yet shown. The changed unit, with the platform grid, was placed and its clock tree built in 19 min, and global routing at the flow's capacity adjustment of 0.25 ended after 30 extra iterations and 1 h 31 min with 3 GCells of overflow. Resumed with `PNR_RESUME=1` at the adjustment of 0.20 that `syn/config.mk` now sets, it routed globally without overflow after 13 extra iterations in 15 min (peak 2.0 GB), with +3.3 ps of setup slack (`i_wr_valid` to a register file write enable) and -0.4 ps of hold slack at BC (read pointer to a register file macro), worst of both corners. Hold is repaired to no margin in nwl_wfifo, and a hold margin is the next step. Its detailed route has not been run. nwl_rx around the block is laid out from an interim abstract of nwl_wfifo, in place of the final one that `make pnr` writes, with the same pins. It was written from the database of nwl_wfifo after clock tree synthesis, at the RTL with registered drop counts, once the grid of `syn/nwl_wfifo_pdn.tcl` had been put on a copy of that database in place of the platform grid that the layout used, by the flow's `do-generate_abstract` target with `ABSTRACT_SOURCE=4_cts`. The block therefore has the M8 supply straps that nwl_rx connects to, and nwl_wfifo must be laid out again with that grid before nwl_rx can take its final abstract. The platform grid gives the block M6 supply pins under its M7 wiring, which nwl_rx cannot reach. The grid was checked on nwl_wfifo only in global routing, at the flow's capacity adjustment of 0.25 that `syn/config.mk` has since lowered to 0.20 for nwl_wfifo. On a copy of its clock tree database with the new grid, the flow's own global route step (its `do-5_1_grt` target) ended with an overflow of 2 after 30 extra iterations, where the layout of nwl_wfifo with the platform grid had ended with 3 before the adjustment was lowered. The global route of nwl_wfifo with the new grid at the lower adjustment has not been run. In the floorplan of nwl_rx, each supply net has 210 vias from the M9 straps to the block's M8 straps, and `check_power_grid` found every shape of both nets connected. With its cells all around the block, nwl_rx overflowed in global routing on a 220 um die (20,000 or more GCells after 5 extra iterations) and on a 260 um die (10,110 GCells after 10 extra iterations), many of them across the block. With its cells left of the block and the bus on the left edge, on a 380 by 290 um die, `make pnr-nwl_rx PNR_GOAL=grt PNR_CORES=2` placed it, built its clock tree and routed it globally without overflow after 8 extra iterations (3,179 GCells still overflowed after 5, most of them in the strips above and below the block near its left end), in 55 min with a peak of 3.6 GB. `make pnr-grt-corners-nwl_rx` then gave +80.3 ps of WC setup slack (from the block's drop counts to `o_inflight_dec`), +70.1 ps of WC hold, +318.2 ps of BC setup and +0.3 ps of BC hold. The clock tree synthesis put 11 delay buffers ahead of the tree of the flops of nwl_rx against the block's own insertion delay, and still left 1,064 write data pins of the block short of hold by up to 84 ps, which took 3,400 hold buffers, and 27 more after global route. An earlier run on a 340 by 290 um die, with a hard blockage over everything right of the cells, stopped in detailed placement with 924 port and repeater buffers unplaced. The detailed route of nwl_rx has not been run, for lack of memory and time on this machine. |
| Layout of the stages | Of the parts of a step, nwl_loc, nwl_csum and nwl_ucode pass `make pnr` on the current design and SDC, and nwl_key at its reduced size. nwl_tcam at its reduced size is routed with 0 violations and meets setup, but fails hold at BC by 3.0 ps (total -10.4 ps) on `o_next_index`. After global route its worst hold slack was +50.3 ps. In the routed design the worst hold path runs from an entry flop through two hold buffers to that output, whose minimum delay of 41.5 ps is a stage budget, and it has not been compared with the same path after global route. A larger hold margin for nwl_tcam, or a hold repair after detailed routing, which the flow does not run, is the next step, and neither has been tried. nwl_alu passed before the SDC clock latency rule, at 30% utilization, after a first attempt at 40% was stopped in detailed routing with 13,805 violations. On the current design and SDC it has had two attempts. In the first, under a 6 GiB limit, the router was killed by the kernel in its second iteration when the machine ran out of memory. In the second, under an 8 GiB limit on 2 cores, the router needed 8.4 GB and was stopped by the limit at 40 percent of its seventh iteration after 2 h 39 min, with 12,675, 2,635, 2,716, 88, 3 and 3 violations after the first six. A run resumed from that global route on 3 cores under 12 GiB was stopped by hand after 21 minutes, so that nwl_loc could take its memory and cores. Its setup slack after global route is +25.2 ps on `o_size`, whose stage budget leaves a narrow window, and its hold slack +0.6 ps on the same port, so a routed pass is not assured. nwl_ext has no final figures: in two attempts its router needed more than 7.4 GB and was stopped by memory, with 3,367 violations after its second iteration at best (see Physical layout). nwl_loc is covered in its own row. nwl_step and nwl_stage are not laid out. Every detailed router of a step part needed 4.5 to 8.4 GB, so no more than three of them fit side by side on this 23 GB machine. |
| Layout of nwl_loc | Passes `make pnr` on the current design and SDC (table above), on the fourth attempt, with a clock delay chain of 22 BUFx4 and the `o_region` boundary split at the middle of its slack. Resumed from global route with `PNR_RESUME=1` on 3 cores under an 11 GiB limit, its detailed router had 7,537, 1,256, 1,208, 23, 5, 5 and 0 violations after each iteration and took 49 min with a peak of 8.5 GB. nwl_loc meets the 60% port budget before placement (+566.4 ps in `make synth SYN_TOP=nwl_loc`), with the 500 ps ideal latency that the SDC gives `i_clk`. In layout the unit's own clock tree reaches the register of the worst path after 124 ps (WC, after global route), while the input budget stays referred to the 500 ps source latency of the virtual clock, so every input path has about 375 ps less than before placement. The paths from `i_offset` and `i_region_off` through the start sum and the shift selects (a fanout of about 1,000 each) to the region register lose the rest to wires and fanout buffers. Inside the stage these inputs come from registers behind the same clock tree. The same applies to any unit laid out alone with a clock tree much shorter than 500 ps and deep logic behind its inputs. The first attempt at 30% utilization (a 72 um die) reached detailed routing in 36 min on 2 cores with -34.7 ps of setup slack after global route (total -1,292 ps). Its detailed router, with two threads, was stopped by the 5 GB memory limit 15 min later at the start of its second iteration, after 7,137 violations in the first. The second attempt at 40% (a 63 um die), with hold repaired to 50 ps, reached -3.7 ps after global route in 29 min on 2 cores (peak 0.8 GB). Its detailed router on one core had 8,608 violations after the first iteration, 1,808 after the second and 91 after the fourth, and ended with 0 after 1 h 44 min (peak 5.8 GB, above the 5 GB limit that stopped the other runs). With the routed parasitics the WC setup slack fell to -70.6 ps (total -7,489 ps), on the same paths from `i_offset`, and every other check passes (table above). The third attempt, at 40% with setup repaired to 80 ps and no delay chain, left -358.4 ps of hold slack at the `o_region` outputs after global route. They leave straight from flops clocked 70 ps after the clock input at BC, and the stage budget of `o_region` left a window of 222 ps between its hold and setup checks, narrower than the spread of the tree between BC and WC, so the hold repair could not insert a buffer. That boundary is now split at the middle of its slack (see Port budgets inside a step), and nwl_loc takes the clock delay chain of nwl_key and nwl_tcam. With the ten buffers of those units the outputs still missed hold by 159 ps at BC after clock tree synthesis, and 3,276 hold buffers filled the core to 61 percent, so global routing ended with an overflow of 3,761. With 22 buffers, clock tree synthesis added 185 hold buffers and left +190.9 ps of setup and +50.0 ps of hold slack, and after global route, with 29 more, +174.1 ps and +50.0 ps at 43.8% utilization, 18 min after the start on 2 cores. Its detailed router on 2 cores had 7,537, 1,256, 1,208, 23, 5 and 5 violations after the first six iterations and was stopped by its 7 GiB memory limit in the seventh, after 1 h 10 min. |
| Layout of nwl_ucode | Passes `make pnr` on the current design and SDC (table above). The 64 macros lie in eight bands of four pin-facing pairs from `syn/nwl_ucode_macros.tcl`. In the first attempt, on a 160 um die, the detailed router on one core passed its 5 GB memory limit at 10% of its first iteration. In the second, on the present 146 by 118 um die, it passed 5 GB between 20% and 30% of its first iteration. An earlier run with the coarser GCells below was stopped in its first iteration by a shutdown of the machine. Routed with GCells twice the size of the global router's (`syn/pnr_drt_gcell.tcl`), three threads held at most 4.9 GiB, and the violations after each iteration were 6,717, 1,090, 739, 13, 1, 1 and 0. |
| Netlist of nwl_csum | Resolved in the testbench models. `make gate-sim GATE_FINAL=nwl_csum` failed with 192 errors in `top-cases_std` when Verilator took the platform's flop models. Those models let a flop load the value of the same clock edge from the flop that drives it, which `make gate-cells` shows on a pipeline of flop cells. The Verilator gate runs now take flop and latch models written by Yosys from the platform's Liberty file. With them `make gate-sim`, `make gate-reset` and `make gate-csum` pass with the final nwl_csum of the current design, whose unit test fails 27,590 of 46,448 checks with the platform's models (see Physical layout and Verification Plan, section 8.5). The netlist that failed before was laid out with an earlier budget and no longer exists, so it has not been run again. No flop pair of the netlist was traced to the race, so the cause rests on the flop model being the only change that makes the failure come and go. |
| Clock latency of the port budgets | The SDC counts every port budget from a virtual clock 500 ps behind the clock input, the insertion delay taken for the flops outside the unit. In the layouts of nwl_ext, nwl_key and nwl_tcam without a delay chain, the units' own trees reached their flops 170 to 265 ps after the clock input at WC (clock tree synthesis reports). A path from an input to a flop therefore loses about 300 ps of its budget, and a path from a flop to an output must be about 300 ps slower at BC to meet its minimum delay. nwl_ext failed setup by 8.4 ps on inputs to its slice registers after global route, and needs a setup margin of 40 ps in the flow's repair (+32.7 ps after global route). Without a chain nwl_tcam kept -141.1 ps of hold on `o_action` after global route. The paths from 875 entry flops to `o_action` were below the 50 ps hold margin, and each needs its own delay before it joins the setup-critical path from `i_key`, where a BUFx2 would cost about 36 ps at WC for the 12 ps it adds at BC. The flow's hold repair works on the worst path of one endpoint at a time. It resets its buffer count whenever it takes a buffer back for costing setup, and then ends at the next pass that leaves fewer buffers than it began with, which in nwl_tcam happened after 558 buffers. nwl_key needed 5,124 hold buffers, and three that the repair after global route put behind the join with the 395 ps path from `i_apply` left that path 74.7 ps short. `syn/pnr_clock_delay.tcl` now puts ten BUFx4 between the clock input and the root buffer of nwl_key and nwl_tcam after clock tree synthesis, and both repair setup to 50 ps (SETUP_SLACK_MARGIN). After global route their flops are clocked 556 to 661 ps after the clock input at WC and 298 to 368 ps at BC, nwl_tcam has 74 hold buffers and nwl_key 2,119, and both meet timing (see Physical layout). `syn/pnr_repair.tcl` can also repeat the hold repair after such an early end (PNR_HOLD_REPAIR_ROUNDS, 10 for these units), but neither run needed a second round. The chain is common to every flop, so paths between flops do not change. It moves the tree away from 500 ps in both directions: at WC a path from an input to a flop gains 56 to 161 ps over a tree of exactly 500 ps, and at BC it gains 132 to 202 ps of hold slack, while the outputs lose at both corners. Taken against a tree of 500 ps, the worst of these input paths still have at least +280 ps (nwl_key) and +353 ps (nwl_tcam) of WC setup slack and +286 ps and +308 ps of BC hold slack. Inside the stage both sides of these ports share one tree, so the chain belongs to the layout of the unit alone. The alternative, a virtual clock latency equal to the unit's own tree, is a change of the SDC and has not been made. nwl_loc takes a chain of 22 BUFx4 (see Layout of nwl_loc), and nwl_ext does not take one. |
| Gate-level coverage | The gate-level runs are functional, at zero delay and without the cells' timing. Of the final netlists only those of nwl_csum and nwl_loc have been run: an earlier one of nwl_csum failed `make gate-sim` with the platform's flop models, that of the current design passes all three targets with the Liberty models, and that of nwl_loc passes `make gate-sim` and `make gate-reset` (see Physical layout). The final netlists of nwl_cfg, nwl_wfifo, nwl_ext, nwl_ucode and nwl_alu have not been run. Apart from the step units given in `GATE_FINAL`, the stages are RTL in `make gate-sim` and Yosys word-level netlists in `make gate-reset`, where a final step unit sits in stage 0 only, because Icarus ran out of the 6 GB limit with it in all 24 steps. nwl_key and nwl_tcam are laid out at reduced sizes and cannot take the place of their RTL. The Verilator runs take the flops from the Liberty file and Icarus from the platform's Verilog, so the two targets do not simulate the same flop models. Which flop pairs meet the race of the platform's models depends on Verilator's ordering, so a netlist that passed with them, as the four synthesized units did before, was not shown free of it. A netlist with a clock gate cell cannot be built for Verilator, since the Liberty file gives those cells no function. |
| Tables that the check refuses | A table with a reachable invalid word, an illegal opcode, select or size source, value source or action code cannot be committed, so the top-level tests no longer parse such words. The exception program lost its cases of an invalid word, an unwritten word, action code 3 and illegal codes, whose selectors now miss. The datapath's handling of them is still tested by `unit-stage` and the model's by `test-model`, and the top-level random programs are made with the generator's `--checked` option. |
| Mixed-version detection in the random commit runs | 64- and 65-byte frames end inside the tunnel stack, so every result of `top-commit_random64` and `_65` is UNKNOWN or TRUNCATED, and a mixed-version parse shows there only in the version stamps of the steps before the exception. `top-commit_random_long` parses most packets through all twelve steps, but its rewrites are lighter (30% of its rounds rewrite one or two entries), because denser rewrites of the tunnel program let fewer than 30% of the packets reach step 11. `top-commit_random64` fails unless at least 10% of its results differ between the two banks' images (34% did), and `top-commit_random_long` unless step 11 is entered by at least 40%. Both bounds are the testbench's own. The version stamps of the standard program take 11 key bytes from it. |
| Mutant M39 | Waived. The mutated loop reads a ninth extract field past the end of the microcode word. Verilator reads zero there and the `dsec` proof ties the undefined read to zero, so neither a test nor the proof can show it. |
| Random programs | The five CI seeds of `top-random_prog_1` to `_5` were chosen from 60 to 99 by the generator's own statistics so that together they raise every exception kind, and their packets are random bytes with ready held high. With the `--checked` option that the table check needs, their programs still raise NO_PROGRAM, UNKNOWN, TRUNCATED, WINDOW, MALFORMED, NO_PROGRESS and DEPTH between them. A long packet at exactly offset 128 running a word that touches no byte is never reached. `make sweep-random` over seeds 200 to 229 with 10,000 packets each passed, 300,000 packets with no difference. The backpressure tests `top-random_prog_bp` and `_bp_2` use seeds fixed before their first run, whose programs parse at most five and six steps. Deep parses under backpressure come from the tunnel program and one program made with the generator's `--deep` option (seed 153). |
| Result loss under backpressure | The backpressure tests accept a lost result only if ready was low at some point 40 to 120 cycles after the start beat of its packet. The lower bound of 40 cycles is the testbench's own and is not given by the specification. The result rate after a stall is checked only for results whose start beat is 120 or more cycles back, and the rate while ready stays high is not checked, since the specification gives none. |
| RAM read data | The macro models give X on read data after any clock edge without a read, so a test fails where the design relies on held data. Verilator turns such an X into a random value, and the proofs use flop arrays that hold their read data, so no proof covers this. |
| APB transfer held through reset | A requester that holds an unfinished transfer through a one-cycle reset sees it complete afterwards with no effect and no PSLVERR. The Interface Specification, section 2.2, requires the requester to drop it. |
| Mutant proofs | A `dsec` proof starts both netlists with every flop at zero and ties undefined values to zero, so a fault whose only effect is an X would not be found. |
| Top-level testbench build | Verilated without the DFG pass, the model takes 321 s of CPU time to build, about 40 s of it in Verilator and the rest in 125 C++ files of at most 8.5 s each. With the DFG pass it took 445 s, but its tests ran 10 to 17% faster (`top-linerate64`, `top-commit_random64`, `top-random_prog_1` and `top-commit_access_bank`, 1,091 s of CPU time for all 68 without it). The pass is left out because it renumbers temporaries in the model headers on most one-line RTL changes, and a changed header recompiles the whole model in every top-level mutant. Turning off expansion or optimization slowed `top-linerate64` 2.1 and 6.8 times. |
| CI run time | Two clean-clone runs of `.ci/run` took 28 min 34 s and 26 min 32 s on this 8-core machine with nothing else running, 1.5 to 3.5 minutes under the 30-minute aim, so little growth is left before the aim is missed. It has not been timed on a 2-core machine. Its phases share one job server, which needs GNU make 4.4 to reach every model build, and the proofs run beside it. A shared model for `make test` and `make coverage` would save about 1,400 s of CPU time but changes what `make test` runs, so it was not made. |
