# Newlyn-PRS

Newlyn-PRS is a microcode-programmable packet parser for one 400 Gb/s port
group, written in SystemVerilog. It taps a 2048-bit segmented receive bus with
up to four packet starts per beat, captures the first 128 bytes of every
packet and parses them in two engines of twelve header steps at 320 MHz. It
returns one result per packet, in arrival order, holding a 512-bit lookup key,
a header map of up to twelve (type, offset) pairs and an exception record.
All protocol knowledge is in tables that are loaded over APB.

```
 segment bus                                                       result stream
 8 x 256 bit  +--------+   +---------+   +----------------------+   +--------+  2 lanes
 ------------>| nwl_rx |-->| nwl_disp|-->| nwl_stage 0 .. 11    |-->| nwl_out|--------->
              | window |   | start   |   |  engine 0  nwl_step  |   | merge  |
              | FIFO   |   | table   |   |  engine 1  nwl_step  |   | FIFO   |
              +--------+   +---------+   |  nwl_ucode nwl_tcam  |   +--------+
                   |            ^        +----------------------+       |
                   v            |                   ^                   v
              +-------------------------------------------------------------+
 APB4 <------>| nwl_cfg: registers, table access, epoch, in-flight counts  |--> o_irq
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
  transition table, and four key writes (values or 1 to 16 byte copies).
- Exception record with kind, step, header type and offset. A failed packet
  passes through the remaining steps unchanged and in order.
- 64-entry result FIFO. A lost packet is always reported in the gap field of
  the next result.
- APB4 configuration port with indirect table access, sticky interrupts and
  counters.

In this release the tables have two banks of storage, and bank 0 is the only
bank parsed. Commit, revert, drain, the table check, SECDED and the header
checksum are not built (see Known issues).

## Layout

| Path | Content |
|---|---|
| rtl/ | Design, one module per file, file list rtl/nwl_top.f |
| sw/nwl_regs.h | Register map for software |
| doc/ | Interface specification, programming reference, design description, design review, verification plan |
| dv/model/ | C reference model, program reader and APB loader, called over DPI |
| dv/tb/ | Top-level testbench |
| dv/unit/ | Unit testbenches |
| dv/tests/cases/ | Programs and packet cases written for the tests |
| dv/mutants/ | Mutant table (deliberate test bugs) |
| dv/formal/ | SymbiYosys proofs and their harnesses |
| dv/scapy/ | Scapy packet and header offset generator |
| syn/ | Lint waivers |
| scripts/ | Test, lint, elaboration and mutant scripts |

## Use

The test command is `make ci`, which runs `make lint`, `make elab`, `make
test`, `make coverage`, `make formal` and `make mutants`. Verilator 5.052, slang, Yosys with read_slang,
SymbiYosys with Bitwuzla, gcc and Python 3 are needed, and `make test`
installs Scapy 2.8.0 from PyPI into a virtual environment in the build folder. `.ci/run` installs missing tools and runs `make ci`.

## Measured results

The figures below were measured by the make targets named with them, in
Verilator simulation with assertions on. Latency is counted from the beat that
carries the start segment to the first cycle in which the result is valid.

| Figure | Target | Requirement | Measured |
|---|---|---|---|
| Back-to-back 64-byte frames at 400 Gb/s, twelve-step tunnel program, ready high | `make top-linerate64` | no lost result over 200,000 packets | 200,008 packets, 0 lost |
| 65-byte frames, three segments each, tunnel program, ready high | `make top-linerate65` | no lost result over 200,000 packets | 200,008 packets, 0 lost |
| Start-of-packet to result latency, both line-rate tests | `make top-linerate64`, `make top-linerate65` | at most 120 cycles, same for every depth and program | 105 to 106 cycles |
| Latency, random sizes with idles inside packets | `make top-random_sizes` | at most 120 cycles | 105 to 109 cycles |
| Latency, every other contract-keeping test with ready high | `make test` | at most 120 cycles | 105 to 109 cycles |
| RTL line and branch coverage (Verilator line points, waived assertion code excluded) | `make coverage` | 90% | 99.8% of lines, 99.5% of branches |
| Formal proofs (k-induction, depth 2 to 3) of the window FIFO, result FIFO, dispatch and in-flight counts | `make formal` | proved | 4 of 4 proved |
| Run time of the whole CI flow on 8 cores, clean clone | `make ci` | aim of 30 minutes | 34 minutes |
| Mutants killed | `make mutants` | 30 drawn, survivors tested or proved equivalent, at most two waived | 23 killed, 2 waived, 5 open (see Known issues) |

The split between flops and SRAM macros has not been measured, because no
synthesis run has been made.

## Known issues

| Item | Reason |
|---|---|
| Commit, revert, drain, epochs above 0 and the table check | Not built. Every `i_commit` strobe is refused with reason 1 and bank 0 is the only bank parsed. |
| SECDED on the microcode and the ECC exception | Not built. The decoder output is tied to no error, so ECC is never raised. |
| Header checksum (`csum_en`, CHECKSUM) | Not built. `csum_en` is ignored. |
| Eight-instance commit test | Not built. |
| Synthesis, timing, layout and the gate-level test (`make synth`, `make pnr`) | Not run. Cycle budgets are met by construction only, and the flop and SRAM split is not measured. |
| Mutants M08, M10, M15, M18, M28 survive | Each is equivalent by reading (listed in the mutant table) but is not yet proved with eqy. An eqy run on M15 did not finish in 10 minutes. They are reported by `make mutants` and do not fail it. |
| Cover points | The verification plan's cover points are not yet written as cover properties. The window FIFO gap saturation (`nwl_wfifo.sv` lines 102 and 103) is never reached, and no test produces an ECC result. |
| Formal cover of the result FIFO drop path | The cover run does not reach a full 64-entry FIFO. The drop path is covered by the induction proof and by simulation only. |
| APB outputs `o_pready`, `o_pslverr` and `o_prdata` | Decoded combinationally from the APB inputs, so the port needs an input-to-output timing constraint. |
| `i_res_ready` | Drives the result FIFO read enables in the same cycle, so it must come from a flop. |
| Top-level testbench build | Takes 6 to 10 minutes, most of it compiling the design's C++. |
| CI run time | `make ci` took 34 minutes on 8 cores, above the 30-minute aim. It has not been timed on a 2-core machine. |
