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
- Arrays above 4,096 bits on the ASAP7 fakeregfile macros through `pmd_ram_1r1w`, with
  simulation models of the macros in `dv/macros`. The one-port wrapper `pmd_ram_sp` for the
  fakeram macros is tested but used by no unit.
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
ASAP7 (`$FLOW_HOME`) are needed for synthesis and layout only, and Icarus Verilog for
`make gate-x` only. Where ccache is installed, the simulation models are compiled through
it.

| Command | What it runs |
| --- | --- |
| `make test` | Unit, top-level and model tests (pytest, cocotb on Verilator) |
| `make lint` | Verible format check, Verilator `-Wall` and slang on `rtl/pmd_hs.f` and `rtl/pmd_cpe.f` |
| `make elab` | Yosys elaboration of both tops: latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs in `dv/formal` |
| `make coverage` | `make test` with line, branch and cover-point coverage, failing below 90 % or on a required cover point not hit |
| `make mutants` | The mutant table in `dv/mutants` against each row's test, and the equivalence proofs |
| `make accuracy` | Uncoded BER and LLR scale of the fixed-point model against the float64 model |
| `make synth SYNTH_TOP=...` | OpenROAD flow synthesis at 425 MHz on ASAP7, with a per-unit area report |
| `make unit-bits SYNTH_TOP=...` | Bits in flops, adders, multipliers and macros per unit of a top |
| `make fanout SYNTH_TOP=...` | Nets with the most loads in a synthesized netlist, by RTL name (also run by `make synth`) |
| `make synth-timing SYNTH_TOP=... CORNERS=BC` | The timing report of a finished synthesis, again, at the corners named |
| `make pnr SYNTH_TOP=...` | OpenROAD flow through routing |
| `make gate GATE_TOP=...` | A netlist of `make synth` under its cocotb tests in Verilator, outside CI |
| `make gate-x GATE_TOP=...` | A netlist of `make synth` started from X in Icarus, control outputs after reset, outside CI |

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
| LLR slope of the fixed-point model against float max-log, 4x4, every modulation, both detectors, uncorrelated channels | none set; the test asks for slope 1 within 0.05 | 0.999 to 1.003 | `make test` (`test_llr_slope`) |
| LLR scale against float max-log times the gain, 4x4 and 8x8, every modulation, both detectors, 3 channels, at the BER 1e-3 point and 6 dB above | none set; the test asks for a median ratio of 0.933 to 1.072 and at most 1e-3 of the signs reversed | 0.966 to 1.043 at 70 of 72 points, 0.904 and 0.910 at the other two (known issue 8) | `make accuracy ACCURACY_ARGS="--no-ml --llr-only"`, and a subset in `make test` (`test_llr_scale`) |
| BER gap to float64 max-log at 1e-3, 4x4, 3 modulations, 2 detectors, 3 channels | 0.3 dB | -0.07 to +0.07 dB | `make accuracy ACCURACY_ARGS="--build hs"` |
| The same for the 8x8 model | 0.3 dB | -0.05 to +0.19 dB | `make accuracy ACCURACY_ARGS="--build cpe --no-ml"` |
| Fault capture after the faulty input, handset, worst case measured | 2,000 cycles | 571 | `make test` (`test_top_hs[fault_capture_latency]`) |
| Capture of a received-sample overflow in the last RE, K=16, 4-RB groups, handset / CPE | 2,000 cycles | 14 / 121 | `make test` (`test_top_hs[fault_capture_y_overflow]`, `test_top_cpe[fault_capture_y_overflow]`) |
| Capture of read BUS_ERROR, write BUS_ERROR and RING_FETCH after the error response | 2,000 cycles | 4 / 3 / 9 | `make test` (`test_top_cpe[fault_capture_latency]`) |
| QRD initiation interval, handset / CPE | 48 / 192 cycles | 40 / 144 | `make test` (`test_qrd`) |
| DMA read side, cycles per 8-layer 2-RB group at read latency 64 / 128 | 192 | 97 / 124 | `make test` (`test_dma_read[sustained_rate]`) |
| Job queue neither loses nor duplicates a completion, with reset in any cycle | proof | proved (k-induction) | `make formal` |
| DMA write engine retires every group once and in order, read engine routes every beat to its stream, with reset in any cycle | proof | proved (k-induction) | `make formal` |
| AXI rules of the DMA read and write engines (valid held with a stable payload, burst shape, 4 KB, WLAST, outstanding limits) | proof | proved (k-induction) | `make formal` |
| AXI read rules of the descriptor ring reader and the read arbiter (descriptor burst, one read at a time, read IDs, payload held until ready, every beat routed once to the unit of its ID) | proof | proved (k-induction, depth 2 and 3) | `make formal` |
| Abort drain of a DMA stream once its last read is answered, in cycles with `tready` high, RE / channel stream | 257 / 225 cycles | proved (k-induction) | `make formal` |
| Group contexts: ingest allocates only a free one, in order, and the packer frees only one it holds, with reset in any cycle | proof | proved (k-induction, assume-guarantee at the packer's ports) | `make formal` |
| Packer drain reads every RE of a group once and in order (only those issued if the group is aborted), and sends all its data beats before its status beat | proof | proved (k-induction, packer table and RE issue modeled) | `make formal` |
| Cycles from the job queue's last status input of the oldest job to its record push | 5 from the beat leaving the block | 1, proved (k-induction) | `make formal` |
| Line and branch coverage of `rtl/` | 90 % | 91.9 % lines, 92.2 % branches | `make coverage` |
| Checker cover points required in their builds by `dv/cover_points.csv` | every one hit | 153 of 153 | `make coverage` |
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
| `pmd_dma` (CPE), through `syn/pmd_dma_syn.sv`, with the flop map | 52,275 and 4 fakeregfile 64x64, 8,433 um^2 | +465.1 ps | `make synth SYNTH_TOP=pmd_dma_syn` with the files of the gate-level runs below |
| `pmd_re_issue` (handset), through `syn/pmd_re_issue_syn.sv` | 6,895 and 8 fakeregfile 128x64, 3,111 um^2 | +1,135 ps | `make synth SYNTH_TOP=pmd_re_issue_syn` |
| LMMSE bias and LLR scale of the R inversion (handset), through `syn/pmd_rinv_scale_syn.sv` | 8,501, 1,212 um^2 | +915.0 ps | `make synth SYNTH_TOP=pmd_rinv_scale_syn SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_rinv_scale.sv syn/pmd_rinv_scale_syn.sv"` |
| R inversion back substitution (handset), through `syn/pmd_rinv_backsub_syn.sv` | 35,554, 4,745 um^2 | +687.5 ps | `make synth SYNTH_TOP=pmd_rinv_backsub_syn SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_rinv_backsub.sv syn/pmd_rinv_backsub_syn.sv"` |
| LMMSE filter of the R inversion (handset), through `syn/pmd_rinv_filter_syn.sv` | 33,439, 4,580 um^2 | +845.1 ps | `make synth SYNTH_TOP=pmd_rinv_filter_syn SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_rinv_filter.sv syn/pmd_rinv_filter_syn.sv"` |
| K-best sorter engine of the last search level (handset), through `syn/pmd_kbest_sorter_syn.sv` | 22,691, 3,117 um^2 | +1,522.5 ps | `make synth SYNTH_TOP=pmd_kbest_sorter_syn SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_kbest_sorter.sv syn/pmd_kbest_sorter_syn.sv"` |
| K-best expander of the last search level (handset), through `syn/pmd_kbest_expand_syn.sv` | 29,856, 4,010 um^2 | +809.8 ps | `make synth SYNTH_TOP=pmd_kbest_expand_syn SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_kbest_expand.sv syn/pmd_kbest_expand_syn.sv"` |

Layout through the stock flow, with the same configuration and constraints. The port
delays are timed from the clock pin of one register of the block (Port constraints in the
microarchitecture document), and flops are mapped through `syn/pmd_dff_map.v` (Flop
mapping in the same document). The rows of the register file with the job queue, the RAM
wrapper, the clock gate, the two row stores and the R inversion's scale were run so, with
three flow threads (the RAM wrapper with two), in 5 to 48 minutes and at most 5.7 GB. The
`pmd_select` row was run with an earlier version of the map, which left its 3 flops whose
reset acts only while enabled to ABC (74 minutes, 5.3 GB). The rows of `pmd_re_issue`, the
K-best sorter engine and the QRD tree level were run with the flow's own flop mapping,
which put each synchronous reset into the logic in front of its flop, and the row of the
QRD tree level also with the ports timed from the clock port.

| Unit | Cells | Router DRC | Setup slack slow / fast | Hold slack slow / fast | Command |
| --- | --- | --- | --- | --- | --- |
| `pmd_select` (handset) | 10,103 | 0, no unrouted net | +327.4 / +1,045.9 ps | +101.9 / +44.7 ps | `make pnr SYNTH_TOP=pmd_select_tb CORE_UTILIZATION=30 SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_qrd_out_if.sv rtl/pmd_table_if.sv rtl/pmd_select.sv dv/tests/unit/pmd_select_tb.sv"` |
| `pmd_regs` and `pmd_job_queue` (handset) | 15,540 | 0, no unrouted net | +136.2 / +519.2 ps | +104.1 / +51.5 ps | `make pnr SYNTH_TOP=pmd_job_queue_tb CORE_UTILIZATION=30 SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_ctrl_if.sv rtl/pmd_abort_if.sv rtl/pmd_job_if.sv rtl/pmd_table_if.sv rtl/pmd_ring_if.sv rtl/pmd_status_if.sv rtl/pmd_fault_if.sv rtl/pmd_desc_check.sv rtl/pmd_job_queue.sv rtl/pmd_regs.sv dv/tests/unit/pmd_job_queue_tb.sv"` |
| `pmd_ram_1r1w`, 256 x 128 on four fakeregfile 128x64 | 301 and 4 macros | 0, no unrouted net | +1,162.2 / +1,394.7 ps | +122.9 / +76.3 ps | `make pnr SYNTH_TOP=pmd_ram_1r1w SYNTH_PARAMS="DEPTH 256 WIDTH 128" SYNTH_NAME=pmd_ram_1r1w_macro` |
| `pmd_re_issue` (handset), RE buffer on eight fakeregfile 128x64 | 7,875 (10,411 placed) and 8 macros | 0, no unrouted net | +833.0 / +1,262.1 ps | +58.0 / +26.2 ps | `make pnr SYNTH_TOP=pmd_re_issue_syn CORE_UTILIZATION=20` |
| K-best clock gate, `pmd_kbest_gate` and `pmd_clock_gate`, with the enable from a flop | 232 | 0, no unrouted net | +1,511.8 / +1,585.5 ps | +56.9 / +28.4 ps | `make pnr SYNTH_TOP=pmd_clock_gate_syn SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_grp_info_if.sv rtl/pmd_kbest_gate.sv rtl/pmd_clock_gate.sv syn/pmd_clock_gate_syn.sv"` |
| QRD tree level (handset), first level of a column step | 14,727 | 0, no unrouted net | +813.0 / +1,480.8 ps | +43.8 / +25.6 ps | `make pnr SYNTH_TOP=pmd_qrd_level_syn CORE_UTILIZATION=30 SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_cordic.sv rtl/pmd_qrd_level.sv syn/pmd_qrd_level_syn.sv"` |
| QRD row store (CPE), 32 x 579 on 13 fakeregfile 32x46 | 1,199 and 13 macros | 0, no unrouted net | +1,495.0 / +1,575.4 ps | +53.8 / **-5.9 ps**, a miss (known issue 2) | `make pnr SYNTH_TOP=pmd_ram_1r1w_syn CORE_UTILIZATION=30 SYNTH_PARAMS="DEPTH 32 WIDTH 579" SYNTH_NAME=pmd_qrd_rows SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv syn/pmd_ram_1r1w_syn.sv"` |
| K-best sorter engine of the last search level (handset) | 22,691 (23,187 placed) | 0, no unrouted net | +607.3 / +1,512.8 ps | +60.8 / +29.3 ps | `make pnr SYNTH_TOP=pmd_kbest_sorter_syn CORE_UTILIZATION=30 SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_kbest_sorter.sv syn/pmd_kbest_sorter_syn.sv"` |
| K-best row store of layer 0 (handset), 32 x 159 on 4 fakeregfile 32x46, with a 10 ps hold repair margin | 341 and 4 macros | 0, no unrouted net | +1,501.1 / +1,577.3 ps | +54.6 / +3.0 ps | `make pnr SYNTH_TOP=pmd_ram_1r1w_syn CORE_UTILIZATION=30 SYNTH_PARAMS="DEPTH 32 WIDTH 159" SYNTH_NAME=pmd_kbest_rows_hold10 HOLD_SLACK_MARGIN=10 SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv syn/pmd_ram_1r1w_syn.sv"` |
| LMMSE bias and LLR scale of the R inversion (handset) | 8,363 | 0, no unrouted net | +943.9 / +1,553.1 ps | +57.0 / +26.1 ps | `make pnr SYNTH_TOP=pmd_rinv_scale_syn CORE_UTILIZATION=30 SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_rinv_scale.sv syn/pmd_rinv_scale_syn.sv"` |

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

The units below `pmd_re_issue` in the table are laid out through layout wrappers in
`syn/`. A wrapper puts a flop on every input and output of its unit, as the neighbouring
unit drives and takes that port in the design, so the port delays of the constraints
reach the unit only through flops. Each wrapper keeps the shipped parameters of the
handset, except the QRD row store, which has the CPE's size. The wrappers that have not
been run yet are listed with the files they need. With three flow threads on the shared
machine, the sorter engine took 2 h 26 min and 8.9 GB (detailed routing 1 h 47 min) and
the K-best row store 10 minutes and 1.7 GB.

| Wrapper | Unit | Files in `SYNTH_FILES`, after `rtl/pmd_pkg.sv` |
| --- | --- | --- |
| `syn/pmd_clock_gate_syn.sv` | K-best clock gate and its enable | `rtl/pmd_grp_info_if.sv rtl/pmd_kbest_gate.sv rtl/pmd_clock_gate.sv` |
| `syn/pmd_qrd_level_syn.sv` | First tree level of a QRD column step, two pairs on one CORDIC lane | `rtl/pmd_cordic.sv rtl/pmd_qrd_level.sv` |
| `syn/pmd_ram_1r1w_syn.sv` | A `pmd_ram_1r1w` of `DEPTH` x `WIDTH` written and read from flops: the row store of a QRD column step (`SYNTH_PARAMS="DEPTH 32 WIDTH 579"`) and the K-best row store of layer 0, the largest, which feeds level 0 (`"DEPTH 32 WIDTH 159"`) | `rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv` |
| `syn/pmd_rinv_scale_syn.sv` | LMMSE bias and LLR scale of the R inversion | `rtl/pmd_rinv_scale.sv` |
| `syn/pmd_rinv_backsub_syn.sv` | Back substitution of the R inversion | `rtl/pmd_rinv_backsub.sv` |
| `syn/pmd_rinv_filter_syn.sv` | LMMSE filter generation of the R inversion | `rtl/pmd_rinv_filter.sv` |
| `syn/pmd_kbest_expand_syn.sv` | Child expansion of level 0, the last level of the K-best search | `rtl/pmd_kbest_expand.sv` |
| `syn/pmd_kbest_sorter_syn.sv` | One sorter engine of level 0, the level with the longest paths and the widest path | `rtl/pmd_kbest_sorter.sv` |

The wrapper itself comes last in `SYNTH_FILES`. To lint a wrapper, give Verilator the
same files with the package's waivers, and for the row store the macro models and the
include folder `rtl`:

```
verilator --lint-only -Wall -Irtl --top-module pmd_ram_1r1w_syn -GDEPTH=32 -GWIDTH=579 \
  rtl/lint_waivers.vlt rtl/pmd_pkg.sv rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv syn/pmd_ram_1r1w_syn.sv \
  -f dv/macros/pmd_macros.f
```

Every wrapper in the table passes this check with no waiver of its own.
`syn/pnr_summary.py` reads the reports of one run and prints its row of the layout table,
with the routed and unrouted nets, the placed cell count and the macros, and it stops with
an error on any missing report or unparsed line:

```
python3 syn/pnr_summary.py build/syn/pmd_clock_gate_syn
```

`make pnr` also reports the setup and hold slack at the enable of every ICG cell. The
K-best clock gate's enable check has +2,082.8 / +2,229.8 ps setup and +213.4 / +101.6 ps
hold slack at the slow / fast corner. The enable is one flop of the free-running clock,
so the depth of the gated clock tree does not enter its launch, but the gated tree in the
wrapper is two buffers deep and the check must be timed again in a K-best layout, where
the gate drives a far larger tree.

| Unit | Laid out | Through |
| --- | --- | --- |
| `pmd_select` | whole | `dv/tests/unit/pmd_select_tb.sv` |
| `pmd_regs` and `pmd_job_queue` | whole, together | `dv/tests/unit/pmd_job_queue_tb.sv` |
| `pmd_re_issue` | whole | `syn/pmd_re_issue_syn.sv` |
| `pmd_kbest_gate` and `pmd_clock_gate` | whole, together | `syn/pmd_clock_gate_syn.sv` |
| `pmd_qrd` | by sub-module: one tree level routed clean, the row store routed with a 5.9 ps hold miss | `syn/pmd_qrd_level_syn.sv`, `syn/pmd_ram_1r1w_syn.sv` |
| `pmd_rinv` | by sub-module: the scale routed clean, the filter's layout stopped unfinished, the back substitution synthesized (35,554 cells) and not laid out | `syn/pmd_rinv_scale_syn.sv`, `syn/pmd_rinv_filter_syn.sv`, `syn/pmd_rinv_backsub_syn.sv` |
| `pmd_kbest` | by sub-module: one sorter engine and the row store of layer 0 routed clean, the expander synthesized and not laid out | `syn/pmd_kbest_sorter_syn.sv`, `syn/pmd_ram_1r1w_syn.sv`, `syn/pmd_kbest_expand_syn.sv` |
| `pmd_ingest`, `pmd_mve`, `pmd_lmmse_llr`, `pmd_list_llr`, `pmd_pack`, `pmd_dma` | not laid out | |

### Full tops

`make synth` keeps the units as modules (`SYNTH_HIERARCHICAL=1` in `syn/config.mk`) and
writes the cells, area and macros of each unit to `unit_area.txt` in its build folder. The
full tops are mapped with the flow's ABC area script (`ABC_AREA=1`), because a handset run
with the default speed script was still mapping after 1 hour 50 minutes (known issue 1).
Slack is before placement and with ideal clocks, on data pins, and on paths that do not
start at `rst_n`, because the reset net is one unbuffered net before placement. Every row
is of the shipped RTL. The first two rows were mapped with the flow's own flop mapping.
The third was mapped with the first version of `syn/pmd_dff_map.v`, which had the rules
for plain flops and for a reset over an enable but not for a reset that acts only while
enabled, so those flops (1,692 of them in the CPE job queue) went through ABC as before.
Neither top has been synthesized with the current map. The CPE ran with the slow corner
only (`CORNERS=WC`), and the fast corner of its first netlist was timed on that netlist by
`make synth-timing SYNTH_TOP=pmd_top_cpe CORNERS=BC`.

| Top | Cells | Area (um^2) | Macros | Worst setup slack, slow corner | Worst hold slack, fast corner | Run time, peak memory | Measured by |
| --- | ---: | ---: | ---: | --- | --- | --- | --- |
| `pmd_top_hs` | 2,384,321 | 301,623 | 71 | +480.4 ps | -2.0 ps | 3 h 23 min on the shared machine, 10.4 GB | `make synth SYNTH_TOP=pmd_top_hs ABC_AREA=1` |
| `pmd_top_cpe` | 3,820,338 | 505,092 | 188 | +403.8 ps | -2.0 ps | 2 h 44 min on the shared 8-core machine (Yosys 2 h 24 min and 8.4 GB), about 13.5 GB in its timing step. The fast-corner run reported its data paths after 13 min and was stopped in its clock-gate check to free memory | `make synth SYNTH_TOP=pmd_top_cpe ABC_AREA=1 CORNERS=WC`, then `make synth-timing SYNTH_TOP=pmd_top_cpe CORNERS=BC` |
| `pmd_top_cpe`, first version of the flop map | 3,824,599 | 504,834 | 188 | **-121.8 ps**, through the QRD's `output_read` | not run | 2 h 46 min on the shared 8-core machine (Yosys 2 h 29 min and 8.4 GB), 13.5 GB in its timing step | `make synth SYNTH_TOP=pmd_top_cpe ABC_AREA=1 CORNERS=WC` |

The worst setup path of both tops is the APB read data, from input to output, at
`prdata`. The worst hold path of both at the fast corner ends at a data pin of an LMMSE
LLR store macro (`u_core.u_lmmse_llr/u_group_store`), whose Liberty view asks for 50 ps of
hold. That miss is before any clock tree or hold repair, which the layout flow adds. At the
slow corner the same pin has +47.8 ps. Counting the paths from `rst_n`, the CPE's worst
setup slack at the slow corner is -40.8 ps. That path runs from the `rst_n` port through the
QRD's row-store read enable (`output_read`), which is gated with `rst_n` and is one
unbuffered net with 1,163.6 ps in a single BUFx3 before placement (Timing in the
microarchitecture document). In the CPE netlist of the first version of the flop map,
`output_read` is one BUFx2 with 1,722.2 ps before placement, and the worst setup paths at
the slow corner end behind it at the QRD's output register (`out.sigma_e`), -676.9 ps from
`rst_n` and -121.8 ps from a flop. The map adds no gate to that net, whose buffer is ABC's
choice. At the fast corner the first CPE netlist has +682.5 ps of setup slack. At the slow corner the enable of
the K-best clock gate has +2,194.3 ps of setup and +111.5 ps of hold slack in the CPE, and
its fast-corner check has not been run on the CPE.

The nets with the most loads in each netlist, from `make fanout SYNTH_TOP=pmd_top_hs` and
`make fanout SYNTH_TOP=pmd_top_cpe`, which `make synth` runs after synthesis. Loads are
counted through buffers and across the kept hierarchy, per bit, and a net without an RTL
name is named by the cells that drive it. The clocks are left out: 80,163 loads on `clk`
and 148,855 on the gated K-best clock in the handset, and 237,085 and 180,338 in the CPE.
The microarchitecture document (Timing) gives the reason each of these nets is kept.
Handset:

| Net | Instance | Loads |
| --- | --- | ---: |
| `fetch_column[0]`, `[3]` and `[6]` of the QRD steps | `u_core.u_qrd` | 3,897 each |
| `link_next_ctx[20]`, the `next_ctx` output of a K-best level | `u_core.u_kbest` | 2,471 |
| `fetch_column[1]`, `[4]` and `[7]` | `u_core.u_qrd` | 2,001 each |
| `!(in.ready && in.valid)`, the input register enable | `u_core.u_rinv` | 1,637 |
| `link_next_ctx[10]` | `u_core.u_kbest` | 1,618 |
| `!read_address[0]` of a K-best row store | `u_core.u_kbest.g_level[3].g_store.u_row_store` | 1,595 |

CPE:

| Net | Instance | Loads |
| --- | --- | ---: |
| `fetch_column[0]`, `[4]`, `[8]`, `[12]`, `[16]`, `[20]` and `[24]` of the QRD steps | `u_core.u_qrd` | 7,793 each |
| `!(in.ready && in.valid)`, the input register enable | `u_core.u_rinv` | 5,485 |
| `inverse_take`, the load of the filter stage | `u_core.u_rinv` | 5,372 |
| `qrd_out.valid`, the QRD's output valid | `u_core` | 4,704 |

Cells and area per unit, from the synthesized hierarchy, of the shipped RTL. The DMA row adds up its kept
modules. The share is of the top's area, and the rest of the area is the glue logic of
the tops and the core.

| Unit | Handset cells | Area (um^2) | Macros | Share | CPE cells | Area (um^2) | Macros | Share |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: |
| `pmd_kbest` | 1,368,032 | 170,104 | 4 | 56.4 % | 1,555,379 | 198,201 | 27 | 39.2 % |
| `pmd_qrd` | 474,527 | 62,327 | 28 | 20.7 % | 1,425,631 | 191,569 | 104 | 37.9 % |
| `pmd_rinv` | 154,092 | 17,839 | 0 | 5.9 % | 213,039 | 26,864 | 0 | 5.3 % |
| `pmd_mve` | 88,484 | 11,366 | 16 | 3.8 % | 178,695 | 23,326 | 10 | 4.6 % |
| `pmd_list_llr` | 82,120 | 9,705 | 0 | 3.2 % | 90,836 | 10,794 | 0 | 2.1 % |
| `pmd_lmmse_llr` | 77,416 | 9,188 | 5 | 3.0 % | 80,288 | 9,950 | 9 | 2.0 % |
| `pmd_pack` | 61,340 | 8,870 | 10 | 2.9 % | 75,841 | 11,637 | 18 | 2.3 % |
| `pmd_ingest` | 46,383 | 5,491 | 0 | 1.8 % | 82,265 | 10,065 | 0 | 2.0 % |
| `pmd_re_issue` | 7,771 | 3,267 | 8 | 1.1 % | 11,106 | 5,883 | 16 | 1.2 % |
| `pmd_select` | 9,586 | 1,525 | 0 | 0.5 % | 33,589 | 5,521 | 0 | 1.1 % |
| `pmd_regs` | 11,507 | 1,506 | 0 | 0.5 % | 12,631 | 1,640 | 0 | 0.3 % |
| `pmd_job_queue` | 2,874 | 407 | 0 | 0.1 % | 5,510 | 889 | 0 | 0.2 % |
| `pmd_dma` |  |  |  |  | 54,692 | 8,630 | 4 | 1.7 % |
| Whole top | 2,384,321 | 301,623 | 71 | 100 % | 3,820,338 | 505,092 | 188 | 100 % |

The bits that each unit keeps, measured by `make unit-bits SYNTH_TOP=pmd_top_hs` and
`make unit-bits SYNTH_TOP=pmd_top_cpe` on the elaborated netlist that synthesis starts
from, are given below for the shipped RTL. Bits in flops are registers plus arrays of
4,096 bits or fewer, which are not put on macros. Memory macros are counted apart. The
share is of all bits in flops.

| Unit | Handset bits in flops | Adder bits | Multipliers | Macros | Share | CPE bits in flops | Adder bits | Multipliers | Macros | Share |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: |
| `pmd_kbest` | 143,080 | 43,898 | 80 | 4 | 60.6 % | 172,953 | 48,969 | 192 | 27 | 40.1 % |
| `pmd_qrd` | 51,300 | 28,075 | 47 | 28 | 21.7 % | 169,298 | 69,818 | 111 | 104 | 39.3 % |
| `pmd_rinv` | 10,749 | 2,167 | 33 | 0 | 4.6 % | 27,500 | 3,395 | 33 | 0 | 6.4 % |
| `pmd_list_llr` | 6,989 | 3,932 | 6 | 0 | 3.0 % | 8,489 | 6,189 | 6 | 0 | 2.0 % |
| `pmd_pack` | 6,959 | 816 | 16 | 10 | 2.9 % | 9,873 | 1,156 | 16 | 18 | 2.3 % |
| `pmd_lmmse_llr` | 3,689 | 1,882 | 16 | 5 | 1.6 % | 4,404 | 1,883 | 16 | 9 | 1.0 % |
| `pmd_mve` | 3,377 | 778 | 16 | 16 | 1.4 % | 7,436 | 1,548 | 32 | 10 | 1.7 % |
| `pmd_ingest` | 3,202 | 687 | 17 | 0 | 1.4 % | 6,900 | 965 | 25 | 0 | 1.6 % |
| `pmd_select` | 2,463 | 17 | 0 | 0 | 1.0 % | 9,407 | 17 | 0 | 0 | 2.2 % |
| `pmd_regs` | 1,664 | 604 | 0 | 0 | 0.7 % | 1,749 | 604 | 0 | 0 | 0.4 % |
| `pmd_re_issue` | 1,269 | 307 | 0 | 8 | 0.5 % | 1,651 | 565 | 0 | 16 | 0.4 % |
| `pmd_job_queue` | 1,244 | 82 | 0 | 0 | 0.5 % | 1,252 | 82 | 0 | 0 | 0.3 % |
| `pmd_dma` |  |  |  |  |  | 10,340 | 879 | 8 | 4 | 2.4 % |
| Whole top | 235,985 | 83,245 | 231 | 71 | 100 % | 431,252 | 136,070 | 439 | 188 | 100 % |

The microarchitecture document (Area by unit) explains the largest items and lists the area that no
throughput figure needs.

### Gate-level runs

`make gate` and `make gate-x` run a netlist of `make synth` outside CI, in Verilator under
the cocotb tests and in Icarus from X (see Gate-level runs in the verification document for
what each checks). Every row is one run, on the shared 8-core machine while other builds
ran. Memory is the peak resident size of the largest process.

| Netlist | Run | Result | Time, peak memory | Command |
| --- | --- | --- | --- | --- |
| `pmd_dma` through `syn/pmd_dma_syn.sv`, with the flop map (52,275 cells with 4 macros, 8,433 um^2, synthesis 3 min and 0.57 GB) | `test_dma_read`, the 7 of 11 cases that need no internal signal, and `test_dma_write`, all 10 cases | 17 passed | 4.6 min for both builds and runs, 0.95 GB | `make gate GATE_TOP=pmd_dma_syn GATE_JOBS=2` |
| the same | from X, 1 reset cycle, 200 idle cycles, with the flow's cell models and with the primitive netlist | every control output known under both, traces equal | flow models: compile 7 s and 0.58 GB, run 9 s and 0.18 GB. Primitive netlist: compile 3 s and 0.18 GB, run 4 s and 0.06 GB | `make gate-x GATE_TOP=pmd_dma_syn GATE_X_MODELS="flow primitive"` |
| the same | from X, never reset | 2,212 unknown control values under both, traces equal, so the run fails as it must | under 1 min | `make gate-x GATE_TOP=pmd_dma_syn GATE_X_MODELS="flow primitive" GATE_RESET_CYCLES=0` |
| `pmd_re_issue` through `syn/pmd_re_issue_syn.sv` (6,895 cells with 8 macros) | from X, 1 reset cycle, 200 idle cycles, both cell sets | every control output known under both, traces equal | 9 s for both, primitive compile 0.03 GB | `make gate-x GATE_TOP=pmd_re_issue_syn GATE_X_MODELS="flow primitive"` |
| the same | from X, never reset | 603 unknown control values under both, traces equal, so the run fails as it must | 9 s | `make gate-x GATE_TOP=pmd_re_issue_syn GATE_X_MODELS="flow primitive" GATE_RESET_CYCLES=0` |
| `pmd_regs` and `pmd_job_queue` through `dv/tests/unit/pmd_job_queue_tb.sv` with the CPE's parameters and `ABC_AREA=1` (2,982 flops) | from X, 1 reset cycle, 200 idle cycles, an APB read and an APB write, primitive netlist | every control output known for the 214 cycles after reset, STATUS reads 0 | synthesis 71 s and 0.40 GB, each Icarus step under 2 s and 0.08 GB | `make synth SYNTH_TOP=pmd_job_queue_tb SYNTH_PARAMS="CPE 1" ABC_AREA=1 SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_ctrl_if.sv rtl/pmd_abort_if.sv rtl/pmd_job_if.sv rtl/pmd_table_if.sv rtl/pmd_ring_if.sv rtl/pmd_status_if.sv rtl/pmd_fault_if.sv rtl/pmd_desc_check.sv rtl/pmd_job_queue.sv rtl/pmd_regs.sv dv/tests/unit/pmd_job_queue_tb.sv"`, then `make gate-x GATE_TOP=pmd_job_queue_tb` |
| the same with the flow's own flop mapping (`DFF_MAP_FILE=` on the synthesis command, `SYNTH_NAME=pmd_job_queue_tb_flow_map`) | the same | failed as the CPE top did before the flop map: STATUS read `000000X0` and `irq` was unknown in the 7 cycles after IRQ_ENABLE was written | synthesis 101 s and 0.38 GB | `make gate-x GATE_TOP=pmd_job_queue_tb GATE_NETLIST=build/syn/pmd_job_queue_tb_flow_map/results/asap7/pmd_job_queue_tb/base/1_2_yosys.v` |
| `pmd_top_hs` with `ABC_AREA=1`, shipped RTL (2,384,250 cells of 69 types with 71 macros) | from X, 1 reset cycle, 200 idle cycles, an APB read and an APB write, primitive netlist | every control output known for the 214 cycles after reset | 5 min 19 s: rewrite 73 s, compile 140 s and 6.8 GB, run 104 s and 1.8 GB | `make gate-x GATE_TOP=pmd_top_hs` after `make synth SYNTH_TOP=pmd_top_hs ABC_AREA=1` |
| `pmd_top_cpe` with `ABC_AREA=1`, shipped RTL, the flow's own flop mapping (3,820,338 cells of 71 types with 188 macros) | from X, 1 reset cycle, 200 idle cycles, an APB read and an APB write, primitive netlist | **failed**: every control output known through the idle cycles, but STATUS read `000000X0` (bit 6, the top bit of the slots in use) and `irq` was unknown in the 7 cycles after IRQ_ENABLE was written (Flop mapping in the microarchitecture document) | 20 min: rewrite 150 s, compile 875 s and 11.2 GB, run 172 s and 3.0 GB | `make gate-x GATE_TOP=pmd_top_cpe` after `make synth SYNTH_TOP=pmd_top_cpe ABC_AREA=1 CORNERS=WC` |
| `pmd_top_cpe` with `ABC_AREA=1`, shipped RTL, the first version of the flop map (3,824,599 cells of 69 types with 188 macros) | the same | every control output known for the 214 cycles after reset, STATUS reads 0 | 8 min: rewrite 82 s, compile 245 s and 11.2 GB, run 152 s and 3.0 GB | `make gate-x GATE_TOP=pmd_top_cpe` after `make synth SYNTH_TOP=pmd_top_cpe ABC_AREA=1 CORNERS=WC` |
| the handset netlist, built as block libraries | `test_top_hs[lmmse_then_kbest16]` in Verilator | passed: 4 frames bit-exact, detectors LMMSE, LMMSE, K-best, K-best, registers and completion records equal | 50 min 13 s with 34 of its libraries reused from a run on an earlier netlist, 1.90 GB (the `pmd_mve` block) | `make gate GATE_TOP=pmd_top_hs GATE_JOBS=7 GATE_CELLS_AT_ONCE=200000` |
| a copy of the same with one cell of the LLR output changed (`AO21x1` to `OA21x2` at `llr_tdata[59]`), a deliberate test fault | the same | failed as it must: 4 frames differ | 5 min 17 s, 0.57 GB | the same, with `GATE_NETLIST` naming the copy |
| `pmd_dma` through `syn/pmd_dma_syn.sv`, built as 4 block libraries, on the netlist of the flow's own flop mapping (52,839 cells) | the 17 DMA cases | 17 passed | 14 min 24 s, 0.40 GB | `PMD_GATE_BLOCKS=1 make gate GATE_TOP=pmd_dma_syn GATE_JOBS=2` |

Each DMA run names the netlist of `make synth SYNTH_TOP=pmd_dma_syn` with these files,
the DMA files of `rtl/pmd_cpe.f` with the package, the interfaces and the RAM wrapper:

```
make synth SYNTH_TOP=pmd_dma_syn SYNTH_FILES="rtl/pmd_pkg.sv $(ls rtl/pmd_*_if.sv) \
  rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv rtl/pmd_dma_ring.sv rtl/pmd_dma_stream.sv \
  rtl/pmd_dma_read.sv rtl/pmd_dma_arbiter.sv rtl/pmd_dma_write_fifo.sv \
  rtl/pmd_dma_write_pack.sv rtl/pmd_dma_write_burst.sv rtl/pmd_dma_write_track.sv \
  rtl/pmd_dma_write.sv rtl/pmd_dma_fault_merge.sv rtl/pmd_dma_read_side.sv rtl/pmd_dma.sv \
  rtl/pmd_axi_write_port.sv rtl/pmd_axi_read_port.sv syn/pmd_dma_syn.sv"
```

`make gate GATE_TOP=pmd_top_cpe` runs `test_top_cpe[lmmse_then_kbest16]` on the CPE
netlist, built as block libraries. That case has run at RTL only, because the CPE netlist
came too late for a block build of its 3.8 million cells, so the CPE's gate-level test is
the DMA through its wrapper. With the flow's table-primitive flop models, the Verilator build of
the DMA netlist took 27 minutes, needed 1.35 GB and wrote 68 MB of C++, and the write
engine stopped after its first burst (verification document, Gate-level runs).

With the flow's cell models, the Icarus compile needs about 10 kB per cell, about 24 GB
for the handset, and an earlier compile of the handset netlist was stopped at 13.3 GB.
`make gate-x` therefore rewrites the netlist into primitives first
(`dv/tests/gate/primitive_netlist.py`, into the build folder, from the flow's installed
models). Every combinational cell becomes one UDP whose table is the flow's gate network
evaluated over 0, 1 and X, and the flops, latches and clock gate are the flow's own UDPs
without their timing-check nets. Before the netlist compiles, a generated testbench
compares every cell type used with the flow's model, exhaustively over 0, 1, X and Z for
the combinational cells and over 20,000 random steps for the sequential ones. The whole
traces of both cell sets are compared on the DMA and RE issue netlists only, because the
handset does not compile with the flow's models in the memory allowed.

## Known issues

The test suite passes with these items open. Each has its reason.

1. With the flow's own flop mapping, both full tops meet setup before placement on every
   path that does not start at `rst_n`, but only with the flow's ABC area script
   (`ABC_AREA=1`), because a handset run with the default speed script was still in ABC
   after 1 hour 50 minutes. The CPE has +403.8 ps at the slow corner. Counting the paths
   from `rst_n`, the CPE misses setup by 40.8 ps before placement, through the QRD's
   row-store read enable (`output_read`), which is gated with `rst_n` so that it holds at
   the first reset edge and is one unbuffered net until placement (Timing in the
   microarchitecture document). The CPE netlist of the first version of the flop map
   misses setup at the slow corner by 121.8 ps from a flop and by 676.9 ps from `rst_n`,
   both through that net, which ABC gave a smaller buffer (1,722.2 ps in one BUFx2). Both
   tops miss hold by 2.0 ps at the fast corner at a data pin of an LMMSE LLR store macro,
   before any clock tree or hold repair. The CPE's timing step needs about 13.5 GB with the
   slow corner alone, so its fast corner is timed in a second run (`make synth-timing
   SYNTH_TOP=pmd_top_cpe CORNERS=BC`), which has not been run on the second netlist.
   Neither top has been synthesized with the current flop map, and neither has been
   placed (known issues 2 and 15).
2. Layout: `pmd_select`, the register file with the job queue, one RAM wrapper on four
   macros, `pmd_re_issue` with the eight macros of its RE buffer, the K-best clock gate,
   one QRD tree level, the QRD row store, the R inversion's scale, one K-best sorter
   engine and the K-best row store of layer 0 have been laid out (see the layout table).
   The RE issue is the only unit with macros and logic together that has been routed
   whole, and only with the flow's own flop mapping. With the flop map its first run
   stopped in clock-tree synthesis, where detailed placement could not place one clock
   buffer, on a netlist of an earlier version of the map that has since been changed, and
   its second run was stopped to free memory. `pmd_qrd`, `pmd_kbest`, `pmd_mve`,
   `pmd_pack`, `pmd_lmmse_llr`, `pmd_rinv`, `pmd_ingest`, `pmd_list_llr` and the CPE's
   `pmd_dma` and `pmd_select` have not been laid out whole. The CPE selector through its
   test top has 9,770 pins, more than the 5,724 pin positions of a die at 30 %
   utilization, and its run at 9 % was stopped in global routing to free memory. The
   K-best expander and the R inversion's back substitution have been synthesized through
   their wrappers but not laid out, the R inversion's filter layout was stopped in
   detailed routing to free memory and has no result, and the gate-level simulation of a
   routed netlist has not been run. The wrappers put a flop where the neighbouring logic
   drives a unit, so paths through that logic are not laid out: the K-best row store's
   write data, which in the design includes a 16 x 16 pivot square with no register after
   it, and the level logic in front of the expander. The QRD row store
   (`syn/pmd_ram_1r1w_syn.sv` at the CPE's 32 x 579) misses hold at the fast corner by
   5.9 ps at a write-data pin of a macro. It missed by 0.5 ps after two attempts with the
   flow's own flop mapping, and by 5.9 ps when rerun with the flop map. With a 10 ps
   repair margin (`HOLD_SLACK_MARGIN=10`) its repair stopped at the flow's buffer limit
   after 830 buffers, as it did after 847 with 5 ps. The K-best row store of layer 0
   missed by 4.6 ps and, with the flop map, by 6.9 ps at a macro pin, and it routes clean
   with the 10 ps margin (+3.0 ps). The QRD row store's earlier runs stopped in clock-tree
   synthesis because the constraints timed every port from the ideal clock while the
   input flops sat behind 222 to 301 ps (slow corner) and 135 to 198 ps (fast corner) of
   clock tree. The ports are now timed from the clock pin of one register of the block.
   The macros need 50 ps of hold, and the tree reaches them after the flops that drive
   them, so the repair adds hold buffers on estimated parasitics (827 in the QRD row
   store), the last time after global routing, and a pin can end a few ps short after
   detailed routing moves the clock arrivals. Clocking the macros ahead of the registers
   (`-delay_buffer_derate 0` through `CTS_ARGS`) has not been tried. The register that
   the ports are timed from is the first that the tool lists, so the port model is off by
   up to the block's own skew (44 and 37 ps in the QRD row store), and no clock
   uncertainty is set. The rows that were not run with the flop map are named above the
   layout table.
3. Arrays above 4,096 bits are on the ASAP7 fakeregfile macros, but the
   packer's group fields, the RE issue's context copy and the narrower K-best row stores
   stay in flops because each is 4,096 bits or fewer (see Storage in the
   microarchitecture document). The macro models in `dv/macros` return the old word when
   a read meets a write of the same word, a case that the macros' Liberty views do not
   define. The RAM checker fails a simulation in which a `pmd_ram_1r1w` reads the word
   that it writes in the same cycle.
4. Area is far above the review's estimate. The handset synthesizes to 301,623 um^2 and
   the CPE to 505,092 um^2, and 61 % of the handset's bits in flops are in the K-best
   levels (see the full-top results). Every item of area that the microarchitecture
   document lists as having no throughput reason has been cut. The last but one moved the
   layer count and modulation of a group into the RE tag, which removed four 32-entry
   copies of 800 bits together but made every register and queue entry that holds a tag 6
   bits wider. It saved 368 bits in flops in the handset and 373 in the CPE, as measured
   by `make unit-bits SYNTH_TOP=pmd_top_hs` and `make unit-bits SYNTH_TOP=pmd_top_cpe`.
5. `make synth` keeps the units as modules so that it can report each unit's cells and
   area, and constants do not cross a kept module boundary. The handset's ingest with its
   normalizer, packer, register file and job queue therefore leave out their DMA logic by
   a `DMA` parameter, not by tie-offs at the top. The job queue and normalizer cut came
   last and saved 10 bits in flops (`make unit-bits SYNTH_TOP=pmd_top_hs`). Without the
   DMA the job queue keeps no record of an offered last status beat, because the packer
   reports a job's last status in the cycle after that beat's handshake. The job queue
   checker asserts this timing in every simulation without the DMA, and the handset proof
   of `make formal` assumes it.
6. `make coverage` checks the checkers' cover points against `dv/cover_points.csv`, which
   gives each point and build a reason wherever the point is not required there. Eleven
   points are open, printed on every run without failing it: the RAM checker's read of a
   word in the cycle after it was written, in every build but the RAM benches. The MVE
   reading a group's parameters in the cycle after their broadcast is listed as
   unreachable in both tops. The RE issue marks a context ready at the end of the
   broadcast cycle at the earliest, and it reads an RE from the RE buffer in the cycle in
   which it issues it, so an RE reaches the MVE two cycles after the broadcast at the
   earliest (verification document, Cover points). This is derived from the
   microarchitecture document and is not proved. The QRD holding a group in all 16 of its
   slots is required in the CPE, where `test_top_cpe[qrd_slots_full]` reaches it. That
   case aborts every job once the DMA reads the next, so the RE issue skips its groups and
   only the group path holds the RE buffer, which is full when the QRD takes its 16th
   group. It reaches 16 with no margin, so a later timing change in the RTL can make it
   fail. In the handset the point is listed as unreachable. The QRD takes a group at most
   every 40 cycles and keeps it 462 cycles, and its output waits only for a handover
   because the R inversion takes a group every 32 cycles, so at most 12 groups are inside.
   This is a bound from those figures, not a search. A hit is counted per checker and
   build, so a checker instance that never reaches a point is hidden by another instance
   of the same build that does.
7. Six mutants are proved equivalent by eqy at reduced array sizes (NR 2 and NT_MAX 2 or
   4), not at the shipped sizes. Each proof file gives its sizes and why they are enough.
   M31 is waived, because its extra pipeline beat after reset is dropped by idle sorters
   and a proof over a whole K-best level does not finish in CI time. A waived or proved
   mutant runs the handset tests only.
8. Two of the 72 points of the LLR scale check (verification document, LLR scale) miss its
   criterion: 64-QAM LMMSE on 2-degree channels 6 dB above the operating point, at 56.5 dB
   in the 4x4 model (median ratio 0.904) and at 59.0 dB in the 8x8 model (0.910), against
   0.933 at least. Ingest rounds sigma_e to an integer, which is 3 to 15 at these SNRs, so
   every LLR of a group is scaled by the square of the exact sigma_e over the rounded one,
   0.893 in most 4x4 groups at 56.5 dB. Single groups show the same at the operating
   points of these configurations, which the median does not judge. `make accuracy` runs
   the whole grid, and `make test` runs 12 of its 36 configurations and both failing
   points (`test_llr_scale`, XFAIL).
9. The K-best sorter engine of an RE is implied by the RE issue's intervals and not
   carried in the tag. Only the engine-busy assertion in the sorter checker
   (`pmd_kbest_sorter_checker`) would see a mismatch.
10. An aborted group still passes through the QRD and R inversion before its context is
    released, about 540 cycles in the handset (QRD latency 462 cycles and R inversion
    75 to 78).
11. The CPE DMA does not read ahead across jobs, so a job runs below one RE every 8 cycles
    unless it has enough groups to hide one read latency and the write of its last status
    block (interface specification, Abort in the CPE). Back-to-back one-group jobs of 8
    layers, 64-QAM and 2 RBs are the case the design review worked through.
12. A header that the DMA offers and ingest has not taken at an abort, the state that the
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
13. The CPE port monitor requires the write responses of every LLR line of a group before
    its status block, and it fails an LLR line issued after its group's status block. It
    takes the lines from the model, so it judges only groups that the model predicts, and
    for a group of an aborted job, which may close early, it requires only the lines issued
    by then. The order on the ports is also checked by
    `test_top_cpe[completion_after_last_response]`.
14. The AXI rules are proved unit by unit on the DMA's read engine, descriptor ring
    reader, read arbiter and write engine, each under the assumptions that the other
    units' proofs assert. No proof takes the read side or the whole AXI port at once, so
    `pmd_axi_checker` checks the assembled port in simulation only. The packer's RE order
    is proved on its drain alone, with the packer's group table and the RE issue modeled
    in the harness, so the converters' write order into the reorder buffer and the tags
    that the detectors deliver are checked in simulation only. The context proofs and the
    packer's formal harnesses are of the handset build.
15. The nets that the Timing section of the microarchitecture document marks as fixed are
    driven from flops: the R inversion's and the selector's input readies, a store enable
    per unit for the parameter broadcast, the K-best clock-gate enable and the packer's
    reorder-buffer read enables. Both tops synthesized on this RTL. The nets above 2,000
    loads are the column selects of the QRD steps (3,897 loads in the handset and 7,793 in
    the CPE), the context outputs of the K-best levels (2,471, handset), and in the CPE
    the R inversion's input and filter-stage loads (5,485 and 5,372) and the QRD's output
    valid (4,704). Each is one or two gates from flops, and the Timing section keeps them
    until those units are laid out. No full top has been placed. The RE issue still
    decides each issue in the cycle in which it reads the RE buffer's macros, which the
    unit alone routes with +833.0 ps of setup slack at the slow corner.
16. At the first reset edge the control flops still hold their power-up values, and a
    `pmd_ram_1r1w` whose read and write enables are decoded from them can read the word it
    writes in that cycle. The read data is never used, but the macros leave that read
    undefined. The QRD row stores gate their read enable with `rst_n`. The row stores of
    the DMA stream and write buffer, the K-best and LLR parameter stores, the
    matrix-vector engine, the packer's reorder buffer, the QRD steps' column buffers and
    the RE issue's buffers do not. With the reset monitor (Verification, Unit tests), both
    enables of one RAM were asserted at that edge in 117 edges over 143 handset top seeds
    and 35 over 60 CPE top seeds. In the CPE top, two of those were reads of the word
    being written: K-best level 15 at `PMD_SEED=22` and the reorder buffer at
    `PMD_SEED=30`. At both seeds `test_top_cpe[lmmse_then_kbest16]` fails the RAM checker,
    with or without the monitor, and it passes at its default seed. The unit benches at
    seeds 1–20 showed no such read. The LLR and RE issue benches cannot show one, because
    they drive those enables from bench inputs that are idle in reset. Neither the checker
    nor the monitor judges an edge at time 0, which Verilator can take from a random clock
    of 1 before a unit bench starts its clock.
17. Both synthesized tops pass `make gate-x`: started from X, every control output is
    known from the first cycle after one reset edge, through 200 idle cycles, an APB read
    and an APB write. The handset netlist is of the flow's own flop mapping and the CPE
    netlist of the first version of the flop map. Neither top has been run with the
    current map, which adds the rules for a reset that acts only while enabled. The CPE
    netlist of the flow's own mapping failed the run: ABC had merged the reset of the job
    queue's release pointer into a multiplexer selected by its own wrap bit, so STATUS
    read an unknown slot count (Flop mapping in the microarchitecture document). The job
    queue wrapper with the CPE's parameters shows that failure in a few minutes and passes
    with the map. The runs use the primitive netlist, whose cells are checked one by one
    against the flow's models, and the whole traces of both cell sets have been compared
    on the DMA and RE issue netlists only. The check holds reset for one edge, because the
    specification gives no reset length, and it covers control outputs only, so
    `llr_tdata`, `llr_tlast` and `llr_tuser` stay X while `llr_tvalid` is low. In the CPE
    job queue, 76 flops whose enable depends on their own output have a reset term built
    by ABC through that output, and they reset in the run all the same. The handset
    netlist passes `make gate` with `test_top_hs[lmmse_then_kbest16]`. Verilator needs
    about 21 kB a cell, about 50 GB for the handset netlist and 80 GB for the CPE netlist
    built flat (an extrapolation), so `make gate` builds a top as block libraries, one per
    kept module of 10,000 cells or more, and the nets between blocks pass through the
    libraries' DPI wrappers rather than being simulated as wires. The handset run took 50
    minutes with 34 libraries reused from an earlier netlist, and a build from scratch has
    not been timed. `make gate` has not been run on the CPE netlist, so the CPE's DMA runs
    its unit tests at gate level through its wrapper (17 cases) and the CPE top runs at
    RTL only. Neither run has a routed netlist or delays.
18. The K-best clock gate opens for a K-best group at the R inversion's input, 75 to 78
    cycles in the handset and 273 to 280 in the CPE before the group's parameter
    broadcast, so the gated domain is clocked with nothing to do for that time (design
    review finding AR7). Its power has not been estimated.
