# Pocono-MIMO soft-output MIMO detector

Pocono-MIMO is an adaptive soft-output MIMO detector for the inner receiver of a modem. It
sits between a channel estimator and an LDPC rate-recovery path. For every resource-block
group it runs a sorted MMSE-extended QR decomposition, chooses between a K-best list
sphere detector and an LMMSE detector, and delivers clipped 8-bit max-log LLRs with a
status word per group. The block is written in SystemVerilog for one 425 MHz clock on
ASAP7 and ships in two builds that share one core.

```
  handset: ch_t*, re_t* ──────────────────────┐
  CPE:     m_axi AR/R ─> DMA ring fetch,      │
                         group reads ─────────┤               group contexts (32)
                                              ├─> ingest ──> QRD ──> select ──> rinv ─────┐ F, R, scales, perm
                                              │   (exponent,                              │
                                              │    RE buffer) ──> RE issue ──> MVE ───────┴─┬─> LMMSE LLR ────────┬─> pack
                                              │                                             └─> K-best ─> list LLR ┘    │
  APB ──────────────> regs <──> job queue <───┴───────────── group status ───────────────────────────────────────────┤
                        │                                                                                            │
  handset: llr_t* <─────┼────────────────────────────────────────────────────────────────────────────────────────────┤
  CPE:     m_axi AW/W/B <─ DMA write engine (LLRs, status blocks, retire) <───────────────────────────────────────────┘
                        └─> irq
```

## Features

- Handset top `pmd_top_hs`: 4 receive antennas, 1 to 4 layers, channel and RE packets on
  64-bit AXI4-Stream, LLRs on a 64-bit AXI4-Stream with backpressure, APB4 registers and
  an interrupt.
- CPE top `pmd_top_cpe`: 8 receive antennas, 1 to 8 layers, and a 128-bit AXI4 master
  (`pmd_dma`) that fetches descriptors from a ring in memory, reads each group's channel
  matrix and REs with up to 8 bursts in flight, writes LLRs and a status block per group,
  and completes a job only after the write response of its last status block. Read and
  write error responses end in BUS_ERROR groups and jobs, a failed descriptor read halts
  the ring, and an abort flushes the reads of the aborted job.
- QPSK, 16-QAM and 64-QAM; groups of 1 to 4 RBs (handset) or 2 to 4 RBs (CPE).
- Per-group shared exponent from the largest channel component and sigma, input and
  received-sample saturation counts.
- Sorted MMSE-extended QRD on pipelined CORDIC lanes, one micro-rotation per stage.
- LMMSE path: R inversion with Newton-Raphson reciprocals, filter, bias and per-layer LLR
  scale, per-axis max-log LLRs.
- K-best path: one stage per real level, Schnorr-Euchner enumeration, insertion-merge
  sorters, K from 1 to 16 per job, list max-log LLRs with clipping of missing
  counter-hypotheses, on a gated clock.
- Detector choice per group from the R diagonal spread and the margin over sigma, against
  a firmware-loaded threshold table, with a per-job override.
- Firmware-loaded bit labels (per-axis labels and bit map), two banks each of labels and
  thresholds.
- Four descriptor slots, descriptor validation with placeholders, in-order completion
  records, packet matching by job ID with resync, abort by job ID of a queued, started or
  running job, fault capture and per-code counters.
- Arrays above 4,096 bits on the ASAP7 fakeram and fakeregfile macros through the RAM
  wrappers, with simulation models of the macros in `dv/macros`.
- Register header for software in `sw/pmd_regs.h`.

The arithmetic is bit-true to the arithmetic specification, and the RTL's LLRs equal
the NumPy fixed-point model's in `dv/model` in both builds.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | Ports, packets, LLR stream, descriptor, registers, faults, resets, CPE DMA |
| `doc/algorithm.rst` | Bit-true arithmetic of every unit |
| `doc/design.rst` | Microarchitecture, latencies, storage, DMA, area by unit |
| `doc/design_review.rst` | Review findings with their fixes and covering tests |
| `doc/verification.rst` | Test plan, what each test checks, proofs and mutants |

## Building and testing

You need Verilator 5, Yosys with the slang frontend, slang, SymbiYosys, eqy, Verible and
Python 3.11 with the packages in `dv/requirements.txt`. The OpenROAD flow scripts with
ASAP7 (`$FLOW_HOME`) are needed for synthesis and layout only.

| Command | What it runs |
| --- | --- |
| `make test` | Unit, top-level and model tests (pytest, cocotb on Verilator) |
| `make lint` | Verible format check, Verilator `-Wall` and slang on `rtl/pmd_hs.f` and `rtl/pmd_cpe.f` |
| `make elab` | Yosys elaboration of both tops: latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs in `dv/formal` |
| `make coverage` | `make test` with line, branch and cover-point coverage, failing below 90 % |
| `make mutants` | The mutant table in `dv/mutants` against each row's test, and the equivalence proofs |
| `make accuracy` | Uncoded BER of the fixed-point model against the float64 model |
| `make synth SYNTH_TOP=...` | OpenROAD flow synthesis at 425 MHz on ASAP7, with a per-unit area report |
| `make unit-bits SYNTH_TOP=...` | Bits in flops, adders, multipliers and macros per unit of a top |
| `make pnr SYNTH_TOP=...` | OpenROAD flow through routing |

The test command is `make test`. `bash .ci/run` installs the Python packages and runs
`make lint`, `make elab`, `make coverage` (which runs `make test`), `make mutants` and
`make formal`.

Each build has a file list in `rtl/` that names its top on a `// top:` line
(`rtl/pmd_hs.f`, `rtl/pmd_cpe.f`). Both take the core from `rtl/pmd_core.f` through
`-f`, and every path in a list, the nested list included, is relative to the repository
root, so you run the tools from there.

## Measured results

Each figure names the command that measured it. Targets are the requirements'.

| Quantity | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Handset RE rate, LMMSE, 4 layers, 12-RE groups, 64-QAM and QPSK | 4 cycles per RE | 4.000 | `make test` (`test_top_hs[throughput_64qam]`, `[throughput_qpsk]`) |
| Handset RE rate, K-best K=8, 64-QAM | 4 cycles per RE | 4.000 | `make test` (`test_top_hs[throughput_kbest8]`) |
| Handset RE rate, K-best K=16, 16-QAM | 8 cycles per RE | 8.000 | `make test` (`test_top_hs[throughput_kbest16]`) |
| Handset RE rate of an LMMSE job straight after a K=16 job | 4 cycles per RE | 4 or less (asserted) | `make test` (`test_top_hs[throughput_kbest16_then_lmmse]`) |
| CPE RE rate, LMMSE, 8 layers, 64-QAM, 2-RB groups, read latency 64 | 8 cycles per RE | 8.000 | `make test` (`test_top_cpe[throughput_lmmse]`) |
| CPE RE rate, K-best K=8, same job | 8 cycles per RE | 7.994 | `make test` (`test_top_cpe[throughput_kbest8]`) |
| CPE RE rate, K-best K=16, same job | 16 cycles per RE | 15.983 | `make test` (`test_top_cpe[throughput_kbest16]`) |
| LLRs and status of both tops against the fixed-point model | equal | equal in every top-level case | `make test` (`test_top_hs`, `test_top_cpe`) |
| LLR scale of the fixed-point model against float max-log, 4x4, every modulation, both detectors | none set; the test asks for slope 1 within 0.05 | 0.999 to 1.003 | `make test` (`test_llr_scale`) |
| BER gap to float64 max-log at 1e-3, 4x4, 3 modulations, 2 detectors, 3 channels | 0.3 dB | -0.07 to +0.07 dB | `make accuracy ACCURACY_ARGS="--build hs"` |
| The same for the 8x8 model | 0.3 dB | -0.05 to +0.19 dB | `make accuracy ACCURACY_ARGS="--build cpe --no-ml"` |
| Fault capture after the faulty input, handset, worst case measured | 2,000 cycles | 571 | `make test` (`test_top_hs[fault_capture_latency]`) |
| Capture of a received-sample overflow in the last RE, K=16, 4-RB groups, handset / CPE | 2,000 cycles | 14 / 121 | `make test` (`test_top_hs[fault_capture_y_overflow]`, `test_top_cpe[fault_capture_y_overflow]`) |
| Capture of read BUS_ERROR, write BUS_ERROR and RING_FETCH after the error response | 2,000 cycles | 4 / 3 / 9 | `make test` (`test_top_cpe[fault_capture_latency]`) |
| QRD initiation interval, handset / CPE | 48 / 192 cycles | 40 / 144 | `make test` (`test_qrd`) |
| DMA read side, cycles per 8-layer 2-RB group at read latency 64 / 128 | 192 | 97 / 124 | `make test` (`test_dma_read[sustained_rate]`) |
| Job queue neither loses nor duplicates a completion | proof | proved (k-induction) | `make formal` |
| DMA write engine retires every group once and in order, read engine routes every beat to its stream | proof | proved (k-induction) | `make formal` |
| Line and branch coverage of `rtl/` | 90 % | 91.9 % lines, 92.0 % branches | `make coverage` |
| Mutants killed or proved equivalent, 38 rows (32 core, 6 DMA) | at most 2 waived | 31 killed, 6 proved, 1 waived | `make mutants` |

Synthesis of single units through their test wrappers, before placement, at the slow
corner on data pins. The first five rows were measured before the arrays moved to macros
and have not been rerun.

| Unit | Cells | Worst setup slack | Command |
| --- | --- | --- | --- |
| `pmd_select` (handset) | 10k | +366 ps | `make synth SYNTH_TOP=pmd_select_tb` |
| `pmd_rinv` (handset) | 96k | +385 ps | `make synth SYNTH_TOP=pmd_rinv_tb` |
| `pmd_mve` (handset) | 73k | +542 ps | `make synth SYNTH_TOP=pmd_mve_tb` |
| `pmd_kbest_level` (one of eight handset levels) | 160k | +568 ps | `make synth SYNTH_TOP=pmd_kbest_level` |
| `pmd_qrd` (handset) | 483k | +487 ps | `make synth SYNTH_TOP=pmd_qrd_tb SYNTH_MEMORY_MAX_BITS=8192` |
| `pmd_ram_1r1w`, 512 x 64 on four fakeregfile 128x64 | 518 | +1,346 ps | `make synth SYNTH_TOP=pmd_ram_1r1w SYNTH_PARAMS="DEPTH 512 WIDTH 64"` |
| `pmd_ram_1r1w`, 32 x 159 on four fakeregfile 32x46 | 6 | +1,429 ps | `make synth SYNTH_TOP=pmd_ram_1r1w SYNTH_PARAMS="DEPTH 32 WIDTH 159"` |
| `pmd_dma` (CPE), through `syn/pmd_dma_syn.sv` | 52,839 and 4 fakeregfile 64x64, 8,437 um^2 | +464 ps | `make synth SYNTH_TOP=pmd_dma_syn` |
| `pmd_re_issue` (handset), through `syn/pmd_re_issue_syn.sv` | 6,895 and 8 fakeregfile 128x64, 3,111 um^2 | +1,135 ps | `make synth SYNTH_TOP=pmd_re_issue_syn` |

Layout through the stock flow, with the same configuration and constraints:

| Unit | Cells | Router DRC | Setup slack slow / fast | Hold slack slow / fast | Command |
| --- | --- | --- | --- | --- | --- |
| `pmd_select` (handset) | 10k | 0, no unrouted net | +603 / +831 ps | +30 / +52 ps | `make pnr SYNTH_TOP=pmd_select_tb CORE_UTILIZATION=30` |
| `pmd_regs` and `pmd_job_queue` (handset) | 11.8k | 0, no unrouted net | +151 / +578 ps | +37 / +39 ps | `make pnr SYNTH_TOP=pmd_job_queue_tb CORE_UTILIZATION=30` |
| `pmd_ram_1r1w`, 256 x 128 on four fakeregfile 128x64 | 1.4k and 4 macros | 0, no unrouted net | +1,071 / +1,314 ps | +8.5 / +28 ps | `make pnr SYNTH_TOP=pmd_ram_1r1w SYNTH_PARAMS="DEPTH 256 WIDTH 128" SYNTH_NAME=pmd_ram_1r1w_macro` |
| `pmd_re_issue` (handset), RE buffer on eight fakeregfile 128x64 | 6.9k and 8 macros | 0, no unrouted net | +996 / +1,364 ps | +54.5 / +8.6 ps | `make pnr SYNTH_TOP=pmd_re_issue_syn CORE_UTILIZATION=20` |

Each run names the unit's sources and its test wrapper in `SYNTH_FILES`, as the unit's
test lists them. `pmd_dma` has interface ports, so it is synthesized through a flat-port
wrapper in `syn/`, with the DMA files of `rtl/pmd_cpe.f` and the package and interfaces
they use. Note that slang can take `pmd_dma` itself as the top
(`--allow-toplevel-iface-ports`), but it then gives every interface port its default
parameters, so the LLR stream's `tuser` shrinks to one bit and logic is lost. The test
wrappers have wide flat ports, so the pin count sets the die size. The full design is far
above 40,000 cells and is laid out unit by unit.

`pmd_re_issue` is synthesized and laid out the same way, through `syn/pmd_re_issue_syn.sv`
with the handset's parameters, and both of its runs name these files:

```
make pnr SYNTH_TOP=pmd_re_issue_syn CORE_UTILIZATION=20 SYNTH_FILES="rtl/pmd_pkg.sv \
  rtl/pmd_rebuf_if.sv rtl/pmd_grp_info_if.sv rtl/pmd_grp_param_if.sv rtl/pmd_release_if.sv \
  rtl/pmd_abort_if.sv rtl/pmd_re_if.sv rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv \
  rtl/pmd_re_issue.sv syn/pmd_re_issue_syn.sv"
```

The wrapper leaves undriven the interface members that the RE issue never reads, so
Verilator `-Wall` needs the waiver file `syn/pmd_re_issue_syn.vlt` on its command line.
`make lint` checks the shipped builds only, not the wrappers in `syn/`. At 20 %
utilization the layout took about an hour, 45 minutes of it in detailed routing, and the
router peaked at 4.6 GB.

### Full tops

`make synth` keeps the units as modules (`SYNTH_HIERARCHICAL=1` in `syn/config.mk`) and
writes the cells, area and macros of each unit to `unit_area.txt` in its build folder. The
full tops are mapped with the flow's ABC area script (`ABC_AREA=1`), because a handset run
with the default speed script was still mapping after 1 hour 50 minutes (known issue 1).
Slack is for the slow corner, on data pins, before placement and with ideal clocks, and
the worst path of both tops is the APB read data, from input to output. Both runs were
made on the RTL in which the QRD reads a finished group only into an empty output
register (Latencies and intervals in the microarchitecture document). The K-best row
hand-on that came after them took the CPE from 213 to 188 macros and the handset from 75
to 71, and it has been measured by `make unit-bits` only.

| Top | Cells | Area (um^2) | Macros | Worst setup slack | Run time, peak memory | Measured by |
| --- | ---: | ---: | ---: | --- | --- | --- |
| `pmd_top_hs` | 2,419,383 | 306,739 | 75 | +480.4 ps | 1 h 53 min, 9.6 GB | `make synth SYNTH_TOP=pmd_top_hs ABC_AREA=1` |
| `pmd_top_cpe` | 3,848,234 | 510,294 | 213 | +412.9 ps | 2 h 43 min, 12.1 GB | `make synth SYNTH_TOP=pmd_top_cpe ABC_AREA=1 CORNERS=WC` |

The handset run also timed the fast corner, where the worst hold slack is -2.0 ps into
the data pin of an LMMSE LLR store macro, before any clock tree or hold repair. The CPE
run times the slow corner only (known issue 1).

Cells and area per unit of the same runs, from the synthesized hierarchy. The DMA row
adds up its kept modules. The share is of the top's area, and the rest of the area is
the glue logic of the tops and the core.

| Unit | Handset cells | Area (um^2) | Macros | Share | CPE cells | Area (um^2) | Macros | Share |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: |
| `pmd_kbest` | 1,396,280 | 174,651 | 8 | 56.9 % | 1,572,204 | 202,662 | 52 | 39.7 % |
| `pmd_qrd` | 476,996 | 62,543 | 28 | 20.4 % | 1,430,975 | 191,773 | 104 | 37.6 % |
| `pmd_rinv` | 155,072 | 17,918 | 0 | 5.8 % | 213,904 | 26,927 | 0 | 5.3 % |
| `pmd_mve` | 87,217 | 11,278 | 16 | 3.7 % | 182,138 | 23,660 | 10 | 4.6 % |
| `pmd_list_llr` | 82,893 | 9,810 | 0 | 3.2 % | 91,440 | 10,862 | 0 | 2.1 % |
| `pmd_pack` | 65,490 | 9,256 | 10 | 3.0 % | 79,525 | 12,012 | 18 | 2.4 % |
| `pmd_lmmse_llr` | 78,390 | 9,266 | 5 | 3.0 % | 81,308 | 10,072 | 9 | 2.0 % |
| `pmd_ingest` | 46,141 | 5,450 | 0 | 1.8 % | 79,338 | 9,795 | 0 | 1.9 % |
| `pmd_re_issue` | 7,071 | 3,142 | 8 | 1.0 % | 10,183 | 5,736 | 16 | 1.1 % |
| `pmd_select` | 9,484 | 1,515 | 0 | 0.5 % | 33,699 | 5,536 | 0 | 1.1 % |
| `pmd_regs` | 11,507 | 1,506 | 0 | 0.5 % | 12,633 | 1,639 | 0 | 0.3 % |
| `pmd_job_queue` | 2,834 | 403 | 0 | 0.1 % | 5,464 | 885 | 0 | 0.2 % |
| `pmd_dma` |  |  |  |  | 54,779 | 8,638 | 4 | 1.7 % |
| Whole top | 2,419,383 | 306,739 | 75 | 100 % | 3,848,234 | 510,294 | 213 | 100 % |

The bits that each unit keeps, measured by `make unit-bits SYNTH_TOP=pmd_top_hs` and
`make unit-bits SYNTH_TOP=pmd_top_cpe` on the elaborated netlist that synthesis starts
from, are given below for the shipped RTL. Bits in flops are registers plus arrays of
4,096 bits or fewer, which are not put on macros. Memory macros are counted apart. The
share is of all bits in flops.

| Unit | Handset bits in flops | Adder bits | Multipliers | Macros | Share | CPE bits in flops | Adder bits | Multipliers | Macros | Share |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: |
| `pmd_kbest` | 143,236 | 43,898 | 80 | 4 | 60.6 % | 173,121 | 48,969 | 192 | 27 | 40.1 % |
| `pmd_qrd` | 51,300 | 28,075 | 47 | 28 | 21.7 % | 169,298 | 69,818 | 111 | 104 | 39.2 % |
| `pmd_rinv` | 10,749 | 2,167 | 33 | 0 | 4.5 % | 27,500 | 3,395 | 33 | 0 | 6.4 % |
| `pmd_list_llr` | 7,165 | 3,932 | 6 | 0 | 3.0 % | 8,664 | 6,189 | 6 | 0 | 2.0 % |
| `pmd_pack` | 7,139 | 816 | 16 | 10 | 3.0 % | 10,053 | 1,156 | 16 | 18 | 2.3 % |
| `pmd_lmmse_llr` | 3,809 | 1,882 | 16 | 5 | 1.6 % | 4,524 | 1,883 | 16 | 9 | 1.0 % |
| `pmd_mve` | 3,323 | 778 | 16 | 16 | 1.4 % | 7,376 | 1,548 | 32 | 10 | 1.7 % |
| `pmd_ingest` | 3,204 | 687 | 17 | 0 | 1.4 % | 6,900 | 965 | 25 | 0 | 1.6 % |
| `pmd_select` | 2,463 | 17 | 0 | 0 | 1.0 % | 9,407 | 17 | 0 | 0 | 2.2 % |
| `pmd_regs` | 1,664 | 604 | 0 | 0 | 0.7 % | 1,749 | 604 | 0 | 0 | 0.4 % |
| `pmd_job_queue` | 1,252 | 82 | 0 | 0 | 0.5 % | 1,252 | 82 | 0 | 0 | 0.3 % |
| `pmd_re_issue` | 1,059 | 307 | 0 | 8 | 0.4 % | 1,441 | 565 | 0 | 16 | 0.3 % |
| `pmd_dma` |  |  |  |  |  | 10,340 | 879 | 8 | 4 | 2.4 % |
| Whole top | 236,363 | 83,245 | 231 | 71 | 100 % | 431,625 | 136,070 | 439 | 188 | 100 % |

`doc/design.rst` (Area by unit) explains the largest items and lists the area that no
throughput figure needs.

## Known issues

The test suite passes with these items open. Each has its reason.

1. Both full tops meet setup before placement, but only with the flow's ABC area script
   (`ABC_AREA=1`), because a handset run with the default speed script was still in ABC
   after 1 hour 50 minutes. The first CPE synthesis failed setup by 701.8 ps: the R
   inversion's input ready passed through the selector into the QRD's output handshake,
   where it chose the read enable of all 104 row-store macros (design review finding
   AR4). The QRD now reads a group only into an empty output register, and the rerun
   has +412.9 ps. The CPE run needs `CORNERS=WC`, because its timing step with both
   corners ran out of memory under an 11 GB limit on virtual memory, so its hold at the
   fast corner has not been timed. Neither top has been placed (known issues 2 and 16).
2. Layout: only `pmd_select`, the register file with the job queue, one RAM wrapper on
   four macros and `pmd_re_issue` with the eight macros of its RE buffer have been laid
   out. The RE issue is the only unit with macros and logic together that has been
   routed. `make pnr` of `pmd_lmmse_llr_tb` reached detailed routing and was killed when
   the machine ran out of memory while other builds ran. The other units with macros
   (`pmd_qrd`, `pmd_kbest`, `pmd_mve`, `pmd_pack` and `pmd_lmmse_llr`) have not been laid
   out, and the gate-level simulation of a routed netlist has not been run. A layout of
   one QRD row store alone (`make pnr SYNTH_TOP=pmd_ram_1r1w SYNTH_PARAMS="DEPTH 32 WIDTH
   579" SYNTH_NAME=pmd_ram_1r1w_rows CORE_UTILIZATION=15`, 13 fakeregfile 32x46) stopped
   in clock-tree synthesis. Its write data come straight from the input ports, which
   miss hold at the macro pins by up to 293 ps after the clock tree, and the hold repair
   reached the flow's buffer limit. At 40 % utilization the macro placer found no room
   for the 13 macros.
3. Arrays above 4,096 bits are on the ASAP7 fakeram and fakeregfile macros, but the
   packer's group fields, the RE issue's context copy and the narrower K-best row stores
   stay in flops because each is 4,096 bits or fewer (see Storage in the
   microarchitecture document). The macro models in `dv/macros` return the old word when
   a read meets a write of the same word, a case that the macros' Liberty views do not
   define. The RAM checker fails a simulation in which a `pmd_ram_1r1w` reads the word
   that it writes in the same cycle.
4. Area is far above the review's estimate. The handset synthesizes to 306,739 um^2 and
   the CPE to 510,294 um^2, and 61 % of the handset's bits in flops are in the K-best
   levels (see the full-top results). Of the area that the microarchitecture document
   lists as having no throughput reason, the per-unit copies of modulation and layer
   count are still open.
5. `make synth` keeps the units as modules so that it can report each unit's cells and
   area, and constants do not cross a kept module boundary. The handset's ingest, packer
   and register file leave out their DMA logic by parameter, but the job queue keeps its
   BUS_ERROR record code, the wait for pending status and the last-beat flags (8 bits),
   and the normalizer keeps its read-error bit, which the handset never needs. The job
   queue's checker, formal harness and unit test drive these inputs in the handset
   configuration too, so cutting them there needs the same parameter in all three.
6. The checkers' cover points are reported by `make coverage` but not checked against a
   target. 200 of 277 were hit, counted per checker instance and build. Eight write bursts
   in flight on the AXI master and a fault in both queues of the DMA fault merge are
   reached by `test_top_cpe[write_bursts_full]` and `test_top_cpe[fault_merge_both_sides]`,
   which also check the checkers' own counts. The QRD holding a group in every one of its
   16 slots is the one cover statement that no build reaches. Nothing behind the QRD held
   its output in any run made to reach it, so at most its latency over its interval (11
   groups in the CPE, 12 in the handset) was inside it.
7. Six mutants are proved equivalent by eqy at reduced array sizes (NR 2 and NT_MAX 2 or
   4), not at the shipped sizes. Each proof file gives its sizes and why they are enough.
   M31 is waived, because its extra pipeline beat after reset is dropped by idle sorters
   and a proof over a whole K-best level does not finish in CI time. A waived or proved
   mutant runs the handset tests only.
8. The accuracy study compares hard decisions only. LLR magnitudes are checked by
   `test_llr_scale` for the 4x4 model at one SNR per configuration on uncorrelated
   channels only.
9. The K-best sorter engine of an RE is implied by the RE issue's intervals and not
   carried in the tag. Only the engine-busy assertion in the sorter checker
   (`pmd_kbest_sorter_checker`) would see a mismatch.
10. With random initial state the bound checkers can fire at time zero, before reset. The
    top-level testbenches and the packer, ingest and register file benches hold reset from
    time zero. The other unit benches do not.
11. An aborted group still passes through the QRD and R inversion before its context is
    released, about 540 cycles in the handset (QRD latency 462 cycles and R inversion
    75 to 78).
12. The CPE DMA does not read ahead across jobs, so a job runs below one RE every 8 cycles
    unless it has enough groups to hide one read latency and the write of its last status
    block (interface specification, Abort in the CPE). Back-to-back one-group jobs of 8
    layers, 64-QAM and 2 RBs are the case the design review worked through.
13. A header that the DMA offers and ingest has not taken at an abort, the state that the
    ingest flush exists for, is reached by `test_ingest` abort_flush at unit level only.
    The interface specification does not rule it out at the CPE top, because it does not
    say where ingest may hold a stream, but no CPE top run has reached it. In every stall
    seen there, ingest held a packet either after its header and first payload beat or
    inside an RE payload with the third beat of an RE offered (beat 55 of 96 in
    `abort_held_re_buffer_full` and `abort_held_unissued_reads`). This fits an ingest that
    stops only between REs. With 8 antennas an RE is 4 beats and every payload a multiple
    of 4 beats, so the two beats in ingest's input buffer at such a stop are never the
    last of a packet, and the beat offered behind them is never a header. The
    `abort_flush_*` cases abort while read data is held, and the `abort_held_*` cases
    abort while the block itself holds ingest.
14. The CPE port monitor requires the write responses of every LLR line of a group before
    its status block, and it fails an LLR line issued after its group's status block. It
    takes the lines from the model, so it judges only groups that the model predicts, and
    for a group of an aborted job, which may close early, it requires only the lines issued
    by then. The order on the ports is also checked by
    `test_top_cpe[completion_after_last_response]`.
15. The DMA's AXI rules (valid held until ready, burst limits, the 4 KB rule) are checked
    in simulation by `pmd_axi_checker` and the CPE port monitor, and not proved. The DMA
    proofs start in reset and stay out of it, so a reset in mid-traffic is covered by
    simulation only.
16. Some paths meet timing before placement only because their wide nets are not yet
    buffered, and no full top has been placed. A reading of the RTL for such paths found
    these, most at risk first. The R inversion's filter state decides its input ready
    through three pipeline stages, and the selector passes that ready on to the enables
    of about 30,000 register bits in the two units. The R inversion's parameter valid is
    a decode of the same state and enables the context stores of six units, the write
    ports of the K-best row stores among them. The K-best clock-gate enable is an OR of
    seven signals from six units, two of them launched on the gated clock. In the packer,
    the fetch of the next reorder-buffer entry depends on a 32-context lookup, the abort
    bits and the drain arithmetic before it reaches the read enables of the buffer's
    macros. Each can be cut with a registered ready or enable at a cost of about one
    cycle per group or per RE read, which the intervals allow, but none has been changed.
17. At the first reset edge the control flops still hold their power-up values, and a
    `pmd_ram_1r1w` whose read and write enables are decoded from them can read the word
    it writes in that cycle. The read data is never used, but the macros leave that read
    undefined. The QRD row stores gate their read enable with `rst_n`. The row stores of
    the DMA stream and write buffer, the K-best and LLR parameter stores, the
    matrix-vector engine, the packer's reorder buffer, the QRD steps' column buffers and
    the RE issue's buffers do not. The top and unit runs at their fixed seeds show no
    such read in them. Other seeds were not run.
