# Newlyn-PRS

Newlyn-PRS is a microcode-programmable packet parser for one 400 Gb/s port
group, written in SystemVerilog. It parses the first 128 bytes of every packet
at 320 MHz and returns one result per packet in arrival order. All protocol
knowledge is in tables loaded over APB and replaced under traffic, so that
every packet is parsed by exactly one table version.

```
 segment bus  +--------+   +---------+   +----------------------+   +--------+  result stream
 ------------>| nwl_rx |-->| nwl_disp|-->| nwl_stage 0 .. 11    |-->| nwl_out|--------->
 8 x 256 bit  | window |   | start   |   |  engine 0  nwl_step  |   | merge  |  2 lanes
              | FIFO   |   | table   |   |  engine 1  nwl_step  |   | FIFO   |
              +--------+   +---------+   |    (with nwl_csum)   |   +--------+
                   |            ^        |  nwl_ucode (SECDED)  |       |
                   v            |        |  nwl_tcam            |       v
              +-------------------------------------------------------------+
 APB4 <------>| nwl_cfg: registers, table access, interrupts                |--> o_irq
 i_commit --->| nwl_cnt: counters and microcode error log                   |--> o_commit_done
              | nwl_commit: epoch, banks, strobe, drain, in-flight counts   |
              | nwl_check: shadow bank CRC-32 and consistency rules         |
              +-------------------------------------------------------------+
```

## Features

The main features are given in the following table.

| Feature | Description |
|---|---|
| Receive bus | A 2048-bit bus of eight 256-bit segments and up to four packet starts per beat, with no backpressure. Every break of the traffic contract has a defined, counted outcome |
| Engines | Two engines at one packet per cycle each (640 Mpps), twelve header steps of eight cycles, and a fixed latency for every program and depth. Every step has 16 microcode words of 384 bits, a 64-byte region at any byte offset, eight field extractors of 1 to 32 bits, three four-operation pipelines with a select, a 32-entry ternary transition table, four key writes and a ones' complement header checksum |
| Label stacks | A word can make one of its fields strided, gathering one bit from each of up to 32 stack elements of 2, 4 or 8 bytes, and opcode 12 (CTZ) counts the trailing zeros of its operands, so that one MPLS word consumes up to 15 labels in a step. A stack of D labels takes 1 + ceil((D - 1) / 15) steps, with no added cycle and the latency unchanged. Check rule 9 refuses a stride on a disabled field or one whose last gathered bit is past region bit 511 |
| Microcode protection | A Hsiao (72, 64) SECDED code on every 64-bit chunk. A single-bit error is corrected on every read, and a double-bit error raises ECC for the packet that reads the word and fails the table check |
| Result | A 512-bit lookup key, a header map of up to twelve (type, offset) pairs, an exception record with kind, step, header type and offset, and a gap field that reports every lost packet in the next result. A 64-entry result FIFO sits behind a two-lane output register, and every output is driven from a flop |
| Configuration and tables | APB4 with indirect table access, sticky interrupts, 23 event counters and a microcode error log. Two table banks, of which software reaches only the shadow bank. Every packet is stamped with an 8-bit epoch at its start beat, and every table read for it uses the bank of that epoch. A check reads the shadow bank's 584 entries in 600 cycles under traffic, computes their CRC-32 and applies nine consistency rules. COMMIT is accepted only for a checked image with the armed CRC, REVERT returns to the previous image, a refused strobe records one of seven reasons, and one `i_commit` switches every instance of a chip |
| RAMs | Arrays over 4,096 bits are ASAP7 fakeram7 and fakeregfile macros behind `nwl_ram_sp` and `nwl_ram_tp` |

The standard program (`dv/tests/cases/std.nwl`, Programming Reference section
7) parses the protocols of the following table from its tables alone.
NO_PROGRESS cannot be raised, since every size formula adds a constant.

| Protocol | Header map type | Parsed |
|---|---|---|
| Ethernet II | 0x10 | Always, also as the inner frame of VXLAN |
| 802.1Q and 802.1ad tags | 0x11 | Stacked to any depth the twelve steps allow, only the innermost VLAN ID keyed |
| MPLS | 0x12 | Up to 15 labels above the bottom label in one step and the bottom label in a step of its own, so a stack of D labels takes 1 + ceil((D - 1) / 15) steps with one map entry each. IPv4 or IPv6 chosen by the nibble after the bottom label, DEPTH when the bottom is not reached by step 12, only the bottom label keyed |
| ARP | 0x13 | Size from the address lengths, addresses not keyed |
| IPv4 | 0x20 | Options (IHL x 4), header checksum checked on the outer header and on the inner header of VXLAN (CHECKSUM when wrong), IHL below 5 is MALFORMED, a non-first fragment ends the parse, version nibble not checked |
| IPv6 | 0x28 | Chains of Hop-by-Hop (0x29, position not checked), Routing (0x2A), Destination (0x2B), Fragment (0x2C) and AH (0x2D, also after IPv4) headers, version nibble not checked |
| TCP | 0x30 | Data offset x 4, below 5 is MALFORMED |
| UDP | 0x31 | RTP on a programmable destination port range (16384 to 32767), VXLAN on 4789 |
| ICMP and ICMPv6 | 0x32 | One word for both |
| RTP | 0x33 | Version 2 checked, size 12 + 4 x CC |
| VXLAN | 0x34 | Continues into the inner Ethernet and its whole stack, I flag not checked |

## Use

The design is in rtl/ (file list `rtl/nwl_top.f`), the register map in
`sw/nwl_regs.h`, the documents in doc/, the testbench, C model, proofs and
mutant table (deliberate test bugs) in dv/, and the flow setup in syn/. The
make targets of the following table need Verilator 5.052, slang, Yosys with
read_slang, yosys-abc, SymbiYosys with Bitwuzla, Verible, lcov, gcc, GNU make 4.4 and
Python 3.

| Target | Runs |
|---|---|
| `make ci`, `.ci/run` | The test command: `make lint`, `elab`, `test`, `coverage`, `formal`, `formal-sim` and `mutants` side by side under one job server of `nproc` jobs (`CI_JOBS=`), the proofs three at a time on 8 CPUs and one on 2 (`FORMAL_JOBS=`) and the mutant rows on half the CPUs (`MUTANTS_JOBS=`) beside it, all counted from `nproc`, with one PASS or FAIL line per phase, its log in `build/ci/` and the tests' `N passed, N failed` last. Its test phase runs every test once, on the coverage builds with assertions on (`make test TEST_BUILD=coverage`), which gives each verdict and its coverage data, and its coverage phase merges and checks that data (`make coverage-report`). `.ci/run` installs the Debian packages it lacks (build tools, Python, lcov), fails naming any of Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Bitwuzla or Verible that is missing, and runs `make ci` |
| `make test` | Every test on the plain builds: model self-test, Scapy check (Scapy 2.8.0 installed into a virtual environment in the build folder), unit tests, top-level tests and `top-multi2_commit`, ending with `N passed, N failed` |
| `make coverage` | Every unit and top-level test on the coverage builds, then the merged line, branch and cover point figures against their thresholds |
| `make synth` | Synthesis and timing of the design, or of one unit with `SYN_TOP=`, outside CI |
| `make pnr`, `make pnr-<unit>` | Layout of every unit or of one, and the gate-level checks of the Verification Plan, section 8, outside CI |
| `make top-multi8_commit`, `make sweep-random SEEDS="..."`, `make reseed-<test> RESEED="..."` | The eight-instance test, the random-program test over more seeds and any top-level test with other seeds, outside CI |

## Measured results

The simulation figures below were measured in Verilator with assertions on,
and latency runs from the start beat to the first valid cycle of the result.

| Figure | Target | Requirement | Measured |
|---|---|---|---|
| Back-to-back 64-byte frames, and 65-byte frames of three segments, at 400 Gb/s with ready high, twelve-step tunnel program and standard program | `make top-linerate64`, `top-linerate65`, `top-linerate64_std`, `top-linerate65_std` | no lost result over 200,000 packets, latency at most 120 cycles and the same for every depth and program | 200,008 packets in each run, 0 lost, latency 105 to 106 cycles. Every result took 105 cycles plus the beats of its window after the start beat (Design Description, section 4.2), at every depth of both programs |
| Latency in every other contract-keeping test with ready high | `make test` | at most 120 cycles | 105 to 113 cycles, above 109 only where windows wait in the window FIFO at the contract edge |
| Contract edge (a start deficit of 16 windows), tunnel and standard programs, PARSE_EN toggled | `make top-contract_burst`, `top-contract_burst_std`, `top-contract_toggle` | no lost result, window FIFO backlog of 16 | 3,362, 3,668 and 3,700 packets, 0 lost, backlog 16 in each |
| 500 random commits and reverts with shadow bank rewrites and checks, 64-byte and worst-aligned 65-byte frames at 400 Gb/s, tunnel program with version stamps | `make top-commit_random64`, `top-commit_random65` | no result parsed by mixed versions, none lost, shadow bank writable within 120 cycles of a strobe, latency at most 120 cycles | 388 and 379 COMMITs and 92 and 91 REVERTs accepted, 91 and 99 refused as predicted, 962,501 and 944,430 results, 0 lost, writable after at most 103 cycles, latency 105 to 106 cycles |
| 300 random commits and reverts with 128- to 256-byte frames, most packets parsed through all twelve steps | `make top-commit_random_long` | as above, and step 11 entered by at least 40% of the results | 255 COMMITs and 45 REVERTs accepted, 36 refused, 233,004 results, 0 lost. Step 11 entered by 126,243 (54%), and 119,502 (51%) would differ if step 11 read the other bank. Writable after at most 103 cycles, latency 105 to 106 cycles |
| Two instances on one `i_commit`, 120 rounds with drains, refusals, recoveries and four-start strobes (Verification Plan, section 3.9) | `make top-multi2_commit` | every armed instance accepts the same strobe, the result at COMMIT_SEQ is the first of the new epoch, no mixed versions, none lost, writable within 120 cycles | 149 strobes, 516,045 results, 0 lost, 260 COMMIT_SEQ results checked. Writable after at most 104 cycles, AND of `o_commit_done` high after at most 107, latency 105 to 106 cycles |
| Eight instances as above, 500 rounds, eight traffic profiles | `make top-multi8_commit` (outside CI) | as above | Pass on the present design in 84 minutes. 627 strobes, 6,022,341 results, 0 lost, 4,408 COMMIT_SEQ results checked. Writable after at most 104 cycles, AND of `o_commit_done` high after at most 107, latency 105 to 109 cycles |
| Directed table replacement tests (Verification Plan, section 3.5) | `make top-commit_<name>`, 23 targets | all pass | 23 of 23 passed, in the latest clean-clone `.ci/run` |
| Single-bit microcode errors at line rate, data and code bits, steps 0, 5 and 11 | `make top-ecc_single_data`, `top-ecc_single_code` | no result changed, every corrected read counted | 15,204 packets each, every result equal to the clean parse, 3,107 and 3,123 corrected reads, equal to CNT_ECC_CORR |
| Double-bit microcode errors, as above | `make top-ecc_double_data`, `top-ecc_double_code` | ECC exactly for every packet of the engine that reads the word after the flip, every other result unchanged | 15,204 packets each, 3,054 and 3,154 ECC results, each predicted, equal to CNT_ECC_UNCORR |
| Table reads of words with errors | `make top-ecc_cmd_read`, `top-ecc_check` | corrected CMD read or PSLVERR, check rule 8 | Both pass. A double flip fails rule 8 and COMMIT is refused with CHECK_FAILED, and traffic of the committed bank with one flip made 936 corrected reads |
| The 23 counters and ECC_LOG at the end of every top-level test | every `top-` target | equal to the testbench's own count | equal in every test of `make test` |
| Every test: model self-test, Scapy check, 12 unit tests, 105 top-level tests | `make ci` (on the coverage builds), `make test` | all pass | 119 of 119 passed in the latest clean-clone `.ci/run` |
| Standard program, 2,400 Scapy packets, header maps against Scapy's dissection | `make top-scapy_std` | every map equal | 2,400 of 2,400 equal, every result equal to the model |
| Label stacks of 1 to 40 labels, 268 Scapy frames, header maps against Scapy's label layers grouped in runs of 15 | `make top-scapy_mpls` | every map equal | 268 of 268 equal, every result equal to the model, 5.7 s of CPU on the merged design |
| Label stacks in back-to-back 64-byte and 65-byte frames at 400 Gb/s, 20,000 frames each from a set of 4,000, standard program, ready high | `make top-linerate64_mpls`, `top-linerate65_mpls` | no lost result, latency at most 120 cycles and the same for every depth | 20,008 results in each, 0 lost, 20,000 of 20,000 maps equal to Scapy's, latency 105 to 107 cycles with the fixed part 105 at every depth (1 to 6 steps entered), 10.9 s and 12.8 s of CPU |
| Directed label stacks, MPLS steps of each stack against 1 + ceil((D - 1) / 15) | `make top-cases_lstack` | every result equal to the model, every checked stack in its steps | 45 packets, 40 stacks checked (32 complete, 8 cut by the packet or the window), 5.2 s of CPU |
| Strided fields of strides 2, 4 and 8 and CTZ | `make top-cases_lstride` | every result equal to the model | 20 packets, every result equal to the model, 5.1 s of CPU |
| Rule STRIDE on a disabled strided field and on a last gathered bit of 512, CTZ legal, opcode 13 refused | `make top-commit_rule_stride`, `top-commit_rule_bit512`, `top-commit_rule_ctz`, `top-commit_rule_opcode` | rule, step and index as the model gives them | All four pass, 4.5, 4.7, 5.1 and 5.1 s of CPU |
| Random legal programs over twelve steps, five CI seeds of 3,000 packets, and seeds 230 to 349 | `make top-random_prog_1` to `_5`, `make sweep-random` (outside CI) | every result equal to the model | 15,000 packets, 0 differences. The sweep passed 1,200,960 packets on the present design |
| Header checksum, directed cases of the checksum and standard programs (Verification Plan, section 3.7) | `make top-cases_csum`, `top-cases_std_csum` | every result equal to the model | 47 and 18 packets, every result equal to the model |
| Header checksum, 800 Scapy packets with valid and wrong IPv4 checksums | `make top-scapy_csum` | CHECKSUM exactly where Scapy's verdict is wrong | 796 verdicts scored, 0 disagreements, 408 CHECKSUM results |
| Header checksum, random program of seed 174, 3,000 packets | `make top-random_csum` | every result equal to the model, at least 5% CHECKSUM and 5% made valid, each kind of last range in at least 1% | 628 CHECKSUM, 582 made valid, 0 differences. Last ranges odd passing 264, odd failing 442, even passing 211, even failing 87, above 64 in 141 |
| Random ready stalls, 6,000 packets each: two random programs of random sizes and alignments, the tunnel program and a deep random program | `make top-random_prog_bp`, `top-random_prog_bp_2`, `top-tunnel12_bp`, `top-random_deep_bp` | every delivered result equal to the model, every loss during a stall, step 11 entered by at least 40% (tunnel) and 25% (deep) | 4,651, 4,688, 5,064 and 4,937 delivered, every loss during a stall, step 11 entered by 77% (tunnel) and 88% (deep) |
| Window FIFO drops beyond the contract, each predicted by the testbench (Verification Plan, section 3.10) | `make top-wdrop_lanes`, `top-wdrop_bp`, `top-wdrop_commit`, `top-wdrop_long` | a window dropped exactly when the FIFO is full, the loss in the next gap, counters and INFLIGHT as specified, every kept packet parsed by the bank of its epoch | All four pass. 902, 1,021, 1,203 and 2,430 windows dropped, every one predicted |
| Result rate after a stall (Interface Specification, section 4.1) | `make top-resume_rate` and the tests of Verification Plan, section 3.4 | two results per cycle from the second ready-high cycle | 855 stalls ended with results waiting, 0 cycles short |
| RTL line and branch coverage (lcov, assertion code excluded), and the cover points of the Verification Plan | `make coverage`, `make coverage-report` in `make ci` | 90%, and every point hit | 98.5% of lines (1,772 of 1,799) and 97.8% of branches (4,901 of 5,013), 130 of 130 points hit, in the latest clean-clone `.ci/run` |
| Formal proofs by k-induction of the FIFOs, dispatch, in-flight counts, order, numbering, epochs, table banks and access, the twelve-step chain and the SECDED decoder (Verification Plan, section 4) | `make formal`, `make formal-sim` | proved | 16 proofs, all passed. The SVA versions of eight harnesses pass in Verilator |
| Mutants (Verification Plan, section 7) | `make mutants` | 30 drawn, then rows for each new unit, every survivor tested or proved equivalent, at most two waived | 67 rows: 55 killed, 10 proved equivalent with `dsec`, 2 waived, in the latest clean-clone `.ci/run` |
| Gate-level top-level test on the synthesized nwl_rx, nwl_disp, nwl_out and nwl_cfg, with the final nwl_cfg, nwl_disp, nwl_out or nwl_wfifo in their place, and with the final nwl_csum, nwl_loc, nwl_alu, nwl_ucode or nwl_ext in every step | `make gate-sim` (`top-cases_std`) | every result equal to the model | Pass in each. 107 packets, 0 lost, latency 105 to 106 cycles. With the final nwl_cfg of the present design, `make gate-sim GATE_FINAL=nwl_cfg` passes |
| Gate-level reset from X, as above with a final step unit in stage 0 | `make gate-reset` | outputs low in reset and known after it, reset values read back, the run without reset fails | Pass after 312 cycles with the ignored inputs at zero and at X, and the run without reset failed as it must. With the final nwl_cfg of the present design, `make gate-reset GATE_FINAL=nwl_cfg GATE_MEM_LIMIT=14000000000` passes after 312 cycles in both runs |
| Unit test of nwl_csum on its synthesized and final netlists | `make gate-csum` | no error | 46,448 checks, 0 errors on each |
| Flop models of the gate-level builds | `make gate-cells` | pass with the models the runs take, fail with Verilator on the platform's models | Pass in Verilator with the Liberty models and in Icarus with the platform's models. With the platform's models in Verilator all 189 checks failed, as they must |
| Run time of the whole CI flow | `make ci CI_JOBS=2` on two CPUs (`taskset`), `.ci/run` | at most about 90 minutes on 2 cores, aim of 30 minutes on 8 | 90 min 38 s (9,753 s of CPU) on 2 CPUs beside other work, on the design before the label stack tests. The clean-clone `.ci/run` of the present design took 30 min 58 s (13,139 s of CPU) on 8 jobs, beside one gate-level build for its first half |

`make synth` gave the figures below at WC with an ideal 3125 ps clock and no
wire delay, with the port budgets of the Interface Specification, section 2.3,
or on some ports of marked units those of Design Description, section 4.3.

| Unit | Target | Worst slack | Cells | Flop bits | Macros |
|---|---|---|---|---|---|
| Whole design, nwl_top | `make synth` | +530.4 ps | 5,140,653 | 620,042, 28.3% of the stored bits | 768 fakeram7_64x28, 132 fakeregfile_32x46, 1,570,560 bits of capacity, of which the window FIFO uses 16 of 32 rows and the microcode 16 of 64 |
| nwl_stage, both engines, one of twelve | `make synth SYN_TOP=nwl_stage` | +530.4 ps | 424,131 | 50,451 | 64 fakeram7_64x28 |
| nwl_top without the stages | `make synth` | +649.0 ps, and +2208.9 ps to +2600.1 ps on the stage boundary groups | 150,573 | 15,302 | 132 fakeregfile_32x46 |
| nwl_rx with nwl_rx_capture and nwl_wfifo | `make synth SYN_TOP=nwl_rx` | +925.3 ps | 87,892 | 5,610 | 96 fakeregfile_32x46 |
| nwl_rx_capture | `make synth SYN_TOP=nwl_rx_capture` | +861.6 ps | 49,185 | 5,052 | none |
| nwl_wfifo | `make synth SYN_TOP=nwl_wfifo` | +68.8 ps | 39,519 | 117 | 96 fakeregfile_32x46 |
| nwl_disp | `make synth SYN_TOP=nwl_disp` | +896.8 ps | 15,376 | 2,219 | none |
| nwl_out | `make synth SYN_TOP=nwl_out` | +496.4 ps | 31,515 | 4,943 | 36 fakeregfile_32x46 |
| nwl_cfg with nwl_cnt, nwl_commit and nwl_check | `make synth SYN_TOP=nwl_cfg` | +379.1 ps | 19,134 | 2,531 | none |
| nwl_ucode, stage budgets | `make synth SYN_TOP=nwl_ucode` | +88.4 ps | 18,273 | 433 | 64 fakeram7_64x28 |
| nwl_tcam, stage budgets | `make synth SYN_TOP=nwl_tcam` | +425.5 ps | 43,534 | 5,663 | none |
| nwl_loc, stage budget on `o_region` | `make synth SYN_TOP=nwl_loc`, slack by `make synth-sta SYN_TOP=nwl_loc SYN_PORTS=unit` | +566.4 ps | 14,239 | 576 | none |
| nwl_ext | `make synth SYN_TOP=nwl_ext` | +410.6 ps | 21,836 | 416 | none |
| nwl_csum, stage budgets | `make synth SYN_TOP=nwl_csum` | +329.0 ps | 11,072 | 280 | none |
| nwl_alu, stage budgets | `make synth SYN_TOP=nwl_alu`, slack by `make synth-sta SYN_TOP=nwl_alu SYN_PORTS=unit` | +269.0 ps | 23,009 | 1,224 | none |
| nwl_key, stage budgets | `make synth SYN_TOP=nwl_key` | +164.5 ps | 65,914 | 3,633 | none |

By the Liberty areas in the synthesis statistics of `make synth`, the flops of
the whole design take 226,005 um2 (31.1%) and the SRAM macros 68,668 um2
(9.4%) of its 726,813 um2 of cells and macros.

## Physical layout

`make pnr` lays out each unit with the OpenROAD flow on ASAP7 at 320 MHz at
the WC and BC corners, from `syn/config.mk` (each unit's die, macros, margins
and parameters, with reasons) and `syn/nwl_top.sdc` (the port budgets of the
Interface Specification, section 2.3, as minimum and maximum delays). `make
pnr-report` gives the figures of completed units and fails a unit on an
unrouted net, a router DRC violation, negative setup or hold slack at either
corner, or a missing report. nwl_rx is laid out in three parts, because
around the nwl_wfifo block alone its detailed route needed more memory than
the machine has. nwl_wfifo with its 96 register file macros and
nwl_rx_capture with the window data path are laid out alone as blocks, and
nwl_rx then around their abstracts, with the two blocks side by side. A unit
of more than 40,000 cells alone is laid out at a reduced size that only
`make pnr` sets.

| Unit | Target | Size | Cells | WC setup, hold | BC setup, hold | Routed, DRC | Result |
|---|---|---|---|---|---|---|---|
| nwl_cfg | `make pnr-nwl_cfg` | full | 21,964 | +27.1 ps, +99.2 ps | +380.3 ps, +24.5 ps | every net, 0 | Pass |
| nwl_disp | `make pnr-nwl_disp` | full | 22,713 | +202.0 ps, +101.1 ps | +454.0 ps, +5.3 ps | every net, 0 | Pass |
| nwl_out | `make pnr-nwl_out` | full | 41,020 and 36 macros | +170.6 ps, +103.7 ps | +521.3 ps, +22.4 ps | every net, 0 | Pass |
| nwl_wfifo | `make pnr-nwl_wfifo` | full | 48,924 and 96 macros | +32.9 ps, +127.5 ps | +388.5 ps, +56.2 ps | every net, 0 | Pass |
| nwl_rx_capture | `make pnr-nwl_rx_capture`, `make pnr-grt-corners-nwl_rx_capture` | full | 52,107 | +383.5 ps, +103.8 ps | +531.4 ps, +50.1 ps | global route without overflow, detailed route not completed | Not completed, its detailed route was stopped at a fifth of its first iteration |
| nwl_rx around nwl_rx_capture and nwl_wfifo | `make pnr-nwl_rx PNR_GOAL=grt`, `make pnr-grt-corners-nwl_rx`, around abstracts written from the global routes of both blocks | full | 19,392 and the two blocks | +207.4 ps, +45.1 ps | +315.6 ps, +49.9 ps | global route without overflow, no detailed route | Not completed, the final abstract of nwl_rx_capture does not exist |
| nwl_alu | `make pnr-nwl_alu` | full | 21,462 | +142.4 ps, +83.8 ps | +703.3 ps, +3.5 ps | every net, 0 | Pass on the design before the strided field and CTZ, not yet laid out again |
| nwl_loc | `make pnr-nwl_loc` | full | 15,472 | +205.7 ps, +92.1 ps | +628.0 ps, +21.4 ps | every net, 0 | Pass |
| nwl_csum | `make pnr-nwl_csum` | full | 12,754 | +16.4 ps, +93.2 ps | +382.3 ps, +29.5 ps | every net, 0 | Pass |
| nwl_ucode | `make pnr-nwl_ucode` | full | 20,817 and 64 macros | +171.3 ps, +100.7 ps | +526.5 ps, +31.9 ps | every net, 0 | Pass |
| nwl_ext | `make pnr-nwl_ext` | full | 19,385 | +107.0 ps, +326.2 ps | +476.5 ps, +139.1 ps | every net, 0 | Pass on the design before the strided field and CTZ, not yet laid out again |
| nwl_key | `make pnr-nwl_key` | reduced (`WRITE_COUNT` 2 of 4, `LANE_COUNT` 16 of 64 key bytes) | 21,360 | +74.4 ps, +94.4 ps | +226.9 ps, +2.5 ps | every net, 0 | Pass |
| nwl_tcam | `make pnr-nwl_tcam` | reduced (`ENTRY_COUNT` 16 of 32) | 33,019 | +74.1 ps, +208.8 ps | +559.8 ps, +41.9 ps | every net, 0 | Pass |

## Known issues

Missed targets and checks skipped, waived, argued or not run are listed below.

| Item | Reason |
|---|---|
| Release number | Not claimed. nwl_rx has no completed layout and the gate-level checks have not run on its final netlist, and nwl_ext and nwl_alu, which the label stack change altered, have not passed `make pnr` again. The features of the three releases are built and the simulation targets are met. |
| IR drop of nwl_wfifo and nwl_rx | The platform gives no resistance for M8 and M9, which carry their supply straps, so the final report takes M7's values for them (`syn/pnr_top_rc.tcl`), and the worst drop of nwl_wfifo, 23.1 mV, is an estimate. The stacks from M5 to the M8 straps of nwl_wfifo have one row of cuts, to keep M6 tracks free over the macros, and no limit on IR drop is set. |
| Layout of nwl_rx | Not completed. Laid out flat around the final abstract of nwl_wfifo, nwl_rx routed globally without overflow and met timing at both corners after global route, with 58,295 cells and WC +22.7 ps, +101.0 ps and BC +265.2 ps, +49.3 ps of setup and hold slack (`make pnr-grt-corners-nwl_rx`), but its detailed router held 9.9 GB at a tenth of its first iteration, 17.7 GB at half and 20.4 GB at four fifths on 4 threads, where a 20.75 GB limit stopped it after 61 minutes. The window data path therefore moved into nwl_rx_capture, laid out alone as a block. On 2 threads its detailed route was stopped twice in its first iteration, once by the kernel's out-of-memory killer when the machine ran out of memory, at 6.49 GB of its own 29 minutes into the route step, and once to give its slot to other layouts, at a fifth of the iteration, where the router reported 7.1 GB after 23 minutes of routing, with a peak of 8.85 GB for the step. Whether it stays within 16 GB to the end is not known. Its global route and the global route of nwl_rx around abstracts written from the blocks' own global routes are in the layout table, with the peak of that nwl_rx run at 1.99 GB. nwl_rx has not been laid out around final abstracts. |
| Layout scope | nwl_step and nwl_stage are not laid out, since a stage alone has 415,840 cells, and the reduced nwl_tcam and nwl_key do not fit the stage, so their final netlists cannot take the place of the RTL in the gate-level checks. |
| Clock latency of the port budgets | A unit laid out alone has a clock tree shorter than the 500 ps latency of the port budgets' virtual clock, so nwl_key, nwl_tcam, nwl_alu, nwl_loc and nwl_ext take a clock delay chain (`syn/pnr_clock_delay.tcl`) that the stage, where both sides of a port share one tree, does not need. A virtual clock latency equal to the unit's own tree would avoid it, but that change of the SDC has not been made. |
| Port budgets inside a step | Alone under the 60% port budget, nwl_ucode, nwl_tcam, nwl_csum and nwl_key fail by up to -1259.5 ps on ports that connect inside a step, so those 16 port groups and four outputs of nwl_loc and nwl_alu take budgets from the timing of the stage, and the `o_region` to `i_region` boundary is split at the middle of its slack (Design Description, section 4.3). These budgets must be measured again after a change of a step unit or of the step logic. They were measured again after the strided field and CTZ were added (`make synth SYN_TOP=nwl_stage SYN_KEEP_HIER=1`). Every maximum budget still lay between the new arrival and required times, and three minimum delays were lowered to the new hold requirements (`syn/nwl_top.sdc`). |
| Whole-design synthesis after the label stack change | `make synth` of nwl_top was not run again, so the rows of the whole design and of nwl_top without the stages in the synthesis table are those of the design before the strided field and CTZ. nwl_stage, nwl_ext, nwl_alu and nwl_cfg were synthesized again. |
| Layout after the label stack change | Not completed for nwl_ext and nwl_alu. Both routed globally without overflow on the changed design (`make pnr-<unit> PNR_GOAL=grt`). The detailed route of nwl_ext was stopped at half of its second iteration with 13,206 violations left and 4.2 GB in use, and that of nwl_alu in its first iteration at 4.1 GB. Their final netlists, their layout figures and the gate-level checks with them therefore do not exist for the present design, and the layout table gives their figures on the design before the change. nwl_cfg has been laid out again on the present design. |
| Clock period in synthesis | ABC maps without a delay target, because the flow expects a number after `-period` and `syn/nwl_top.sdc` gives `$clock_period`, so every `make synth` writes an empty period file. Setting `ABC_CLOCK_PERIOD_IN_PS` would change every netlist and synthesis figure, and has not been tried. |
| Whole-design timing in one run | Synthesized as nwl_stage once and nwl_top around it, and timed in thirteen OpenSTA runs, one per step value of the stage strap and one of nwl_top with the stage boundaries, because one run over all twelve stage netlists would need too much memory (`syn/syn.mk`). The boundary run takes a timing model for nine stages, and the stage runs keep the port budget on the stage ports. |
| nwl_rx around a black box | `make synth-part-unit SYN_TOP=nwl_rx SYN_BLACKBOXES=nwl_wfifo` gives no slack, because OpenSTA has no model of the box, and the same holds with nwl_rx_capture as a box. |
| Gate-level checks on final netlists | Run with the final netlists of nwl_csum (on the design before the window FIFO registered its drop counts), nwl_loc, nwl_alu, nwl_ucode, nwl_ext, nwl_cfg, nwl_disp, nwl_out and nwl_wfifo. With the final nwl_cfg alone and every stage in RTL, the Icarus build of `make gate-reset` peaked at 7.0 GB, so it fails under the default 6 GB limit of `GATE_MEM_LIMIT` and was run with 14 GB. nwl_rx and nwl_rx_capture have none, so `make gate-sim` and `make gate-reset` have not run with them. |
| Gate-level method | Functional runs at zero delay, in which the stages are RTL around the named step units in `make gate-sim` and word-level netlists with a final step unit in stage 0 only in `make gate-reset` (Verification Plan, section 8.3). Verilator and Icarus take different flop models, and a netlist with a clock gate cell cannot be built for Verilator (Verification Plan, section 8.5). Icarus 13 takes the SECDED and CRC units only as netlists, since it refuses their packed array constants and gives wrong `$countones` values inside a function. |
| Netlist of nwl_csum | An earlier final netlist failed `make gate-sim` with 192 errors on the platform's flop models in Verilator, taken to be their race (Verification Plan, section 8.5) since only the flop model makes it come and go, though no flop pair was traced. That netlist no longer exists, and a netlist that passes on the platform's models is not shown free of the race. |
| Composition of the order and numbering proofs | `formal-join` checks the statements of the link proofs and not the RTL, and one step of its argument, that following one chosen pair of entries finds the first break of the rule, is argued and not checked by a tool. Epochs are not part of join. |
| Window FIFO share in the in-flight proof | That the tag chain of `formal-front` sums to its counter is argued, not checked by a tool, because k-induction and stateless checks with Bitwuzla and ABC pdr left it undecided. |
| Reset in the twelve-step chain proof | `formal-chain` takes reset in the first cycle only, and reset in any cycle is proved over two steps (`formal-chain_reset`). That twelve steps add no chain state after a reset is argued, not checked by a tool (Verification Plan, section 4.2), because the twelve-step task with reset free is undecided. |
| Formal simulation | `make formal-sim` runs one seed and does not simulate the chain, front, back and join harnesses (Verification Plan, section 4.1). The cfg harness reads zero from its tables, the lag harness takes a testbench model of nwl_cfg, and the SECDED proof has no run (`unit-secded` checks the same outcomes). |
| Mutant proofs | A `dsec` proof starts both netlists with every flop at zero and ties undefined values to zero, so a fault whose only effect is an X would not be found. The proof of M10 once failed when Yosys reached the memory limit of the run while writing nwl_rx. |
| Mutant proof tool | The requirements name eqy or mcy for the equivalence of a surviving mutant, and the table's eight proofs use yosys-abc's dsec. With eqy's default partitions and its SAT strategy, M07, M18, M15 and M28 proved in 64 to 806 s each, and M26, M37, M08 and M10 were still undecided after 900, 150, 150 and 600 s, since their RAM flop arrays give thousands of partitions, so eqy was not adopted. |
| Mutant M39 | Waived. The fault reads a ninth extract field past the end of the microcode word, which Verilator reads as zero and the proof ties to zero, so neither a test nor the proof can show it. |
| Mutant M70 | Waived. The fault resets `beat_any_r` of nwl_rx_capture high, which loads `cap_data_r` in the first cycle after reset. In nwl_rx every lane valid and pending load comes with a beat that reloads `cap_data_r` first, so no test can show it at the ports of nwl_rx, and `dsec` compares nwl_rx_capture at its own ports, where the lane valids are free. |
| Mutant M41 | Placed, not drawn. It holds the microcode half of a fault in which step 11 reads the active bank instead of the bank of its epoch, and the transition half is not in the table, since a row changes one line. |
| Format check | `make lint` requires every RTL file to come out of `verible-verilog-format` unchanged, except that nwl_pkg keeps its one-line localparams aligned on `=`, which the formatter cannot do, so that file does not pass `--verify` alone. |
| Several-instance builds | Verilator refuses the nwl_top block under `--timing`, so `dv/gate/hier_build.sh` verilates it with `--no-timing` after accepting that one error. The cover points are left out, and the version check after a recovery uses the testbench's record of what it wrote. |
| Bounds of the testbench's own | The specification gives none of these bounds: 10% of the results of `top-commit_random64` differing between the banks' images (34% did), step 11 in 40% of the results of `top-commit_random_long` and `top-tunnel12_bp` and in 25% of `top-random_deep_bp`, and ready low 40 to 120 cycles after the start beat for a loss under backpressure. |
| Mixed-version detection | The frames of `top-commit_random64` and `_65` end inside the tunnel stack, so a mixed-version parse shows there only in the version stamps (11 key bytes from the standard program). `top-commit_random_long` rewrites in only 30% of its rounds, so that enough packets reach step 11. |
| Random programs | The five CI seeds were chosen by the generator's statistics to raise every exception kind, with random bytes and ready high. A long packet at offset 128 running a word that touches no byte is never reached, and the programs of the two backpressure seeds parse at most five and six steps. |
| Result rate | Checked only for results whose start beat is 120 or more cycles back, and not while ready stays high, since the specification gives no rate for that. |
| Tables that the check refuses | They cannot be committed, so the top-level tests no longer parse them and the top-level random programs use the generator's `--checked` option. `unit-stage` and `test-model` still test their handling. |
| ECC_LOG clearing under errors | Checked at top level only by its outcome, because the specification does not give the cycle in which the log takes a traffic error. `unit-cfg` checks the rule on nwl_cnt's inputs. |
| INFLIGHT and counters under drops | The specification gives no time for INFLIGHT to follow a drop or an exit, so the drop tests allow margins of their own and compare CNT_START_DROP, CNT_RX_BREAK, CNT_RES_DROP and IRQ_STATUS only once traffic has stopped. A packet with an open window is missing from the upper bound of a read, which can only fail a read wrongly. |
| Engine of a packet in the ECC tests | The testbench takes the dispatch order modulo 2 and does not follow window FIFO drops, which the ECC tests do not make. |
| Checksum verdicts | Scapy and the C model both take a plain ones' complement sum, so a misreading that both share would not be found. |
| Checksum power | nwl_csum computes the pass bits of every size for every packet, also with `csum_en` clear, and nothing gates it. |
| RAM read data | The macro models give X on read data after an edge without a read, so a test fails where the design relies on held data. Verilator turns such an X into a random value and the proofs use flop arrays that hold their read data, so no proof covers this. |
| APB transfer held through reset | A transfer held unfinished through a one-cycle reset completes afterwards with no effect and no PSLVERR. The Interface Specification, section 2.2, requires the requester to drop it. |
| Transition entry write before reset | A CMD write of a transition entry that completes in the cycle before the first reset cycle leaves the entry's old contents, because the reset of the entry's valid bit wins over the write at the next edge, while a microcode or port start write in the same position is written. The Interface Specification, section 2.2, states this outcome, and reset clears the entry's valid bit either way, but an acknowledged write is lost. |
| Top-level model without the DFG pass | With the pass its tests ran 10 to 17% faster, but it renumbers temporaries in the model headers on most one-line RTL changes, which would rebuild the whole model in every top-level mutant. |
| Version stamps of the standard program | The label stack word reads all three of its constants (0x4000, 1 and 2), so the model stamps no version in it and it runs unstamped. A packet whose steps on one side of a mixed-version split are all MPLS steps would not show the mix in its key. `top-win_overflow_commit`, `top-wdrop_commit` and `top-wdrop_long`, which failed while the model refused such a program, pass with the model that leaves the word unstamped. No pipeline of four operations over the word's four fields was found that gives the size of the Programming Reference, section 7.5, with fewer than three distinct constants. |
| Label stack line-rate sets | `top-linerate64_mpls` and `_65` send each of 4,000 Scapy frames five times, to keep the Scapy run short, and 64- and 65-byte frames hold at most 7 labels with an IPv4 header or 2 with an IPv6 header, so deeper stacks are cut by the frame end. |
| CI run time | Missed. On 2 CPUs `make ci` took 90 min 38 s before the label stack tests and mutant rows were added, so the present design is expected to take longer than the 90 minutes that leave margin under the 120-minute limit of a CI run on a 2-core machine. The model builds take about a third of the CPU. Running the mutant rows on the coverage builds, so that CI makes no plain build, was tried but has not been measured in a whole run and is not part of the flow. The 30-minute aim on 8 cores was not measured on an idle machine. |
