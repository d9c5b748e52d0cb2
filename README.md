# Pocono-MIMO soft-output MIMO detector

Pocono-MIMO is an adaptive soft-output MIMO detector for the inner receiver of a modem. It
sits between a channel estimator and an LDPC rate-recovery path. For every resource-block
group it runs a sorted MMSE-extended QR decomposition, chooses between a K-best list
sphere detector and an LMMSE detector, and delivers clipped 8-bit max-log LLRs with a
status word per group. The block is written in SystemVerilog for one 425 MHz clock on
ASAP7 and comes in two builds that share one core. This is release 1.0, and the VERSION
register reads major 1, minor 0 (interface specification, Registers).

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
- Per-group shared exponent from the largest channel component and sigma, the scaled
  sigma carried with 6 fraction bits, and input and received-sample saturation counts.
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
- Arrays above 4,096 bits on the ASAP7 fakeregfile macros through `pmd_ram_1r1w`, whose
  macro inputs come from latches open while the clock is low, so that every unit layout
  with macros needed no hold buffer at a macro pin. Simulation models are in
  `dv/macros`. The one-port `pmd_ram_sp` is tested but not used.
- Register header for software in `sw/pmd_regs.h`.

The NumPy fixed-point model in `dv/model` follows the arithmetic specification, and the
RTL's LLRs and status equal the model's in every top-level case of both builds.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | Ports, packets, LLR stream, descriptor, registers, faults, resets, CPE DMA |
| `doc/algorithm.rst` | Bit-true arithmetic of every unit |
| `doc/design.rst` | Microarchitecture, latencies, storage, timing, flop mapping, DMA, area by unit |
| `doc/design_review.rst` | Review findings with their fixes and covering tests |
| `doc/verification.rst` | Test plan, what each test checks, proofs and mutants |
| `doc/results.rst` | Synthesis, layout and gate-level runs, nets with the most loads, area and bits per unit |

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
| `make rank-sweep RANK_BUILD=cpe` | RANK_DEFICIENT capture latency of one top over a cross of points (`RANK_POINTS`), outside CI |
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

Each figure names the command that measured it, and a proof row names its tasks, each of
which `make formal-task/<task>` runs alone. A target comes from the requirements,
from the interface specification, or from the minimum group period (48 cycles in the
handset and 192 in the CPE), and a row without one says so.

| Quantity | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Handset RE rate from the first to the last status beat of a 40-group job, LMMSE, 4 layers, 12-RE groups, 64-QAM and QPSK | 4 cycles per RE | 4.000 | `make test` (`test_top_hs[throughput_64qam]`, `[throughput_qpsk]`) |
| Handset RE rate, K-best K=8, 64-QAM | 4 cycles per RE | 4.000 | `make test` (`test_top_hs[throughput_kbest8]`) |
| Handset RE rate, K-best K=16, 16-QAM | 8 cycles per RE | 8.000 | `make test` (`test_top_hs[throughput_kbest16]`) |
| Handset RE rate of an LMMSE job straight after a K=16 job | 4 cycles per RE | 4 or less (asserted) | `make test` (`test_top_hs[throughput_kbest16_then_lmmse]`) |
| CPE RE rate from the first to the last status block response of a 16-group job, LMMSE, 8 layers, 64-QAM, 2-RB groups, read latency 64, LLR buffer 0x200 into its 4 KB page | 8 cycles per RE | 8.000 | `make test` (`test_top_cpe[throughput_lmmse]`) |
| CPE RE rate, K-best K=8, same job, LLR buffer 0xFB0 into its page | 8 cycles per RE | 7.994 | `make test` (`test_top_cpe[throughput_kbest8]`) |
| CPE RE rate, K-best K=16, same job, LLR buffer 0xF90 into its page | 16 cycles per RE | 15.983 | `make test` (`test_top_cpe[throughput_kbest16]`) |
| CPE RE rate, LMMSE / K-best K=8, same job at read latency 128, LLR buffer 0x200 / 0xFF0 into its page | 8 cycles per RE | 8.000 / 8.003 (known issue) | `make test` (`test_top_cpe[throughput_lmmse_slow_read]`, `[throughput_kbest8_slow_read]`) |
| LLRs and status of both tops against the fixed-point model | equal | equal in every top-level case | `make test` (`test_top_hs`, `test_top_cpe`) |
| LLR slope of the fixed-point model against float max-log, 4x4, every modulation, both detectors, uncorrelated channels | None set. The test asks for slope 1 within 0.05. | 0.999 to 1.003 | `make test` (`test_llr_slope`) |
| LLR scale against float max-log times the gain, 4x4 and 8x8, every modulation, both detectors, 3 channels, at the BER 1e-3 point and 6 dB above | None set. The test asks for a median ratio of 0.9333 to 1.0715 and at most 1e-3 of the signs reversed. | 0.9985 to 1.0211, every one of the 72 points | `make accuracy ACCURACY_ARGS="--no-ml --llr-only"`, and a subset in `make test` (`test_llr_scale`) |
| BER gap to float64 max-log at 1e-3, 4x4, 3 modulations, 2 detectors, 3 channels | 0.3 dB | -0.10 to +0.09 dB | `make accuracy ACCURACY_ARGS="--build hs"` |
| The same for the 8x8 model | 0.3 dB | -0.04 to +0.14 dB | `make accuracy ACCURACY_ARGS="--build cpe --no-ml"` |
| Fault capture, handset, one fault of each code from DESC_FIELD to INPUT_SAT on LMMSE groups of 4 RBs, worst, from the submit or from the queuing of the faulty packet | 2,000 cycles | 571 | `make test` (`test_top_hs[fault_capture_latency]`) |
| The same, SIGMA_ZERO, RANK_DEFICIENT, ZERO_LAYER and INPUT_SAT from the last beat of the group's input, worst | 2,000 cycles | 473 | `make test` (`test_top_hs[fault_capture_latency]`) |
| Capture of ABORTED after the ABORT write of a queued job, handset | 2,000 cycles | 5 | `make test` (`test_top_hs[fault_capture_abort]`) |
| Capture of a received-sample overflow in the last RE, K=16, 4-RB groups, handset / CPE, from the sample's beat | 2,000 cycles | 14 / 121 | `make test` (`test_top_hs[fault_capture_y_overflow]`, `test_top_cpe[fault_capture_y_overflow]`) |
| The same from the last beat of the group's input | 2,000 cycles | 13 / 120 | the same cases |
| Capture of read BUS_ERROR, write BUS_ERROR and RING_FETCH after the error response | 2,000 cycles | 4 / 3 / 8 | `make test` (`test_top_cpe[fault_capture_latency]`) |
| Capture of RANK_DEFICIENT, CPE, K=16, 4-RB groups, channel read held for RE buffer room, from the last beat of the group's reads / of the singular channel | 2,000 cycles | 1,657 / 1,753 | `make test` (`test_top_cpe[fault_capture_rank_deficient]`) |
| The same, K=8, 32 groups of 2 RBs, channel reads paced to the QRD | 2,000 cycles | 1,755 / 1,803 | `make test` (`test_top_cpe[fault_capture_rank_deficient_2rb]`) |
| The same, K=16, 32 groups of 4 RBs, read latency 384, 30 % stalls on AR and R | 2,000 cycles / none set | 1,570 / 2,067 | `make test` (`test_top_cpe[fault_capture_rank_deficient_slow_read]`) |
| Capture of RANK_DEFICIENT, K=16, singular first group of four 4-RB groups, its REs held back 6,000 cycles after its channel, handset / CPE, from the last beat of the group's input | 2,000 cycles | 473 / 1,657 | `make test` (`test_top_hs[fault_capture_rank_deficient_re_held]`, `test_top_cpe[fault_capture_rank_deficient_re_held]`) |
| Capture of RANK_DEFICIENT, CPE, worst over the swept points (verification document, Capture sweep of a singular channel), from the last beat of the group's reads | 2,000 cycles | 1,775 | `make rank-sweep RANK_BUILD=cpe`, `make test` (`test_top_cpe[fault_capture_rank_deficient_worst]`) |
| The same from the singular channel's last beat, at read latencies up to 128 / the highest found (read latency 512) | None set | 1,857 / 2,175 | `make rank-sweep RANK_BUILD=cpe` |
| Capture of RANK_DEFICIENT, handset, worst over the swept points, from the last beat of the group's input / of the channel packet | 2,000 cycles / none set | 630 / 847 | `make rank-sweep RANK_BUILD=hs`, `make test` (`test_top_hs[fault_capture_rank_deficient_worst]`) |
| QRD initiation interval, handset / CPE | 48 / 192 cycles | 40 / 144 | `make test` (`test_qrd` back_to_back_interval) |
| DMA read side, cycles per 8-layer 2-RB group at read latency 64 / 128 | 192 | 97 / 124 | `make test` (`test_dma_read[sustained_rate]`) |
| Job queue neither loses nor duplicates a completion, with reset in any cycle | proof | proved (k-induction) | `make formal` (`pmd_job_queue.handset`, `.cpe`) |
| DMA write engine retires every group once and in order, read engine routes every beat to its stream, with reset in any cycle | proof | proved (k-induction) | `make formal` (`pmd_dma_write.prove`, `pmd_dma_read.prove`) |
| AXI rules of the DMA read and write engines (valid held with a stable payload, burst shape, 4 KB, WLAST, outstanding limits) | proof | proved (k-induction) | `make formal` (`pmd_dma_read.prove`, `pmd_dma_write.axi`) |
| AXI read rules of the descriptor ring reader and the read arbiter (descriptor burst, one read at a time, read IDs, payload held until ready, every beat routed once to the unit of its ID) | proof | proved (k-induction, depth 2 and 3) | `make formal` (`pmd_dma_ring.prove`, `pmd_dma_arbiter.prove`) |
| Abort drain of a DMA stream once its last read is answered, in cycles with `tready` high, RE / channel stream | 257 / 225 cycles | proved (k-induction) | `make formal` (`pmd_dma_stream.re`, `.ch`) |
| Group contexts: ingest allocates only a free one, in order, and the packer frees only one it holds, with reset in any cycle | proof | proved (k-induction, assume-guarantee at the packer's ports) | `make formal` (`pmd_normalize.prove`, `pmd_pack.prove`) |
| Packer drain reads every RE of a group once and in order (only those issued if the group is aborted), and sends all its data beats before its status beat | proof | proved (k-induction, packer table and RE issue modeled) | `make formal` (`pmd_pack_order.prove`) |
| Cycles from the job queue's last status input of the oldest job to its record push | 5 from the beat leaving the block | 1, proved (k-induction) | `make formal` (`pmd_job_queue.handset`, `.cpe`) |
| Line and branch coverage of `rtl/` | 90 % | 92.1 % lines, 92.5 % branches | `make coverage` |
| Checker cover points required in their builds by `dv/cover_points.csv` | every one hit | 157 of 157 | `make coverage` |
| Mutants killed or proved equivalent, 38 rows (32 core, 6 DMA) | at most 2 waived | 32 killed, 5 proved, 1 waived | `make mutants` |
| Worst setup / hold slack of the handset top at 425 MHz before placement, slow / fast corner | 0 ps or more | setup +211.0 / +709.1 ps, hold +73.8 / +36.7 ps | `make synth SYNTH_TOP=pmd_top_hs ABC_AREA=1` |
| The same, CPE top | 0 ps or more | setup +183.3 / +340.2 ps, hold +73.8 / +36.7 ps | `make synth SYNTH_TOP=pmd_top_cpe ABC_AREA=1 CORNERS=WC`, then `make synth-timing SYNTH_TOP=pmd_top_cpe CORNERS=BC` |
| Netlist of each top under a top-level test, LLRs, status, records and registers against the model | equal | equal (`test_top_hs[lmmse_then_kbest16]`, `test_top_cpe[lmmse_then_kbest16]`) | `make gate GATE_TOP=pmd_top_hs`, `make gate GATE_TOP=pmd_top_cpe` |
| Both netlists started from X with one reset cycle | every control output known | known for the 214 cycles after reset in both | `make gate-x GATE_TOP=pmd_top_hs`, `make gate-x GATE_TOP=pmd_top_cpe` |

Synthesis, layout and gate-level runs, with the area and bits of every unit, are in the
results document. The full design is far above 40,000 cells, so `make pnr` lays it out
unit by unit, each through its test top or a layout wrapper in `syn/`, with the one
configuration and SDC in `syn/`. Two paths of the CPE are laid out at reduced sizes
(known issue 1).

## Known issues

The test suite passes with these items open. Each has its reason.

1. No full top has been laid out (results document, Layout). Routed clean, with no router
   DRC violation and positive setup and hold slack at both corners, are the selector of
   both builds (the CPE's through a pin-limited wrapper, because its ports do not fit its
   die), the register file with the job queue, the RE issue, `pmd_mve`, `pmd_dma`,
   `pmd_lmmse_llr`, `pmd_list_llr`, `pmd_pack`, a `pmd_ram_1r1w` of 256 x 128, the K-best
   clock gate, a QRD tree level of each build and the QRD row store, the K-best expander
   of each build, sorter engine and row store (also behind the clock gate), the R
   inversion's back substitution, filter and scale, and ingest's packet reader with the RE
   buffer and its normalizer, both at the CPE's size. Two paths at the CPE's
   size are laid out at reduced sizes only, because their whole wrappers (71,769 and 67,785
   cells) are larger than any layout that has fit in this machine's 24 GB. The QRD output
   path, from the row-store macros through the permutation select into the selector's
   metric stage with no flop between, routed clean with R's diagonal, the permutation and
   the decision and 56 of its 104 macros, at +176.8 ps of setup slack at the slow corner
   on that path (`make pnr SYNTH_TOP=pmd_qrd_select_syn SYNTH_PARAMS="REDUCED 1"`). Its
   permutation bits drive up to 288 select inputs each in the whole path and far fewer in
   the reduced one. The R inversion's input stage routed clean with the real half of R
   (`make pnr SYNTH_TOP=pmd_rinv_prep_syn`), but its capture enable, which drives about
   6,700 registers in the whole unit and is its worst path before placement (+482.4 ps),
   drives about 800 there. Both tops meet setup and hold at both corners before placement
   only, with ideal clocks, and no run sets a clock uncertainty.
2. The K-best row stores are on the gated clock but are written from R inversion flops on
   the free-running clock, through a 16 x 16 pivot square with no register after it, so
   hold at their input latches depends on the clock gate's insertion delay. Behind the
   gate, the row store of layer 0 routed clean with +31.5 ps of hold at the latch inputs at
   the fast corner and no hold buffer (`make pnr SYNTH_TOP=pmd_kbest_rows_gate_syn`). The
   gate there drives 350 registers and 8 macro clock pins, far fewer than in the whole
   K-best unit, so the clock trees must be checked again when that unit is laid out.
3. The macros' Liberty views do not state that read data hold until the next read, which
   the units rely on (`pmd_lmmse_llr` reads one store word for several layers, and the
   packer's drain holds a read word until it is taken), so the macros that are finally
   used must be checked for it. The views also leave a read of the word being written
   undefined. The models in `dv/macros` hold the data and return the old word, as the flop
   mapping does, and out of reset the RAM checker fails a simulation in which a
   `pmd_ram_1r1w` reads the word that it writes. At the first reset edge the enables still
   hold power-up values and such a read can happen, but its data are discarded (Storage in
   the microarchitecture document). Arrays of 4,096 bits or fewer stay in flops.
4. The area, 302,666 um^2 for the handset and 506,910 um^2 for the CPE, is far above the
   design review's estimate, which no document records, and the K-best levels hold 61 % of
   the handset's bits in flops (results document, Area by unit). Every item without a
   throughput reason that the microarchitecture document lists has been cut. The last but
   one, the layer count and modulation in the RE tag, saved 368 bits in flops in the
   handset and 373 in the CPE (`make unit-bits` with `SYNTH_TOP=pmd_top_hs` and
   `pmd_top_cpe`).
5. Constants do not cross the module boundaries that `make synth` keeps, so a `DMA`
   parameter leaves the DMA logic out of the handset's units. The last cut, in the job
   queue and normalizer, saved 10 bits in flops (`make unit-bits SYNTH_TOP=pmd_top_hs`).
   Without that logic the handset job queue relies on the packer reporting a job's last
   status in the cycle after that beat's handshake. Its checker asserts this in every
   simulation, and the handset task of the job queue proof assumes it.
6. Thirteen cover points are open in `dv/cover_points.csv` and printed on every run
   without failing it: the RAM checker's read in the cycle after a write, in the 11 builds
   other than the RAM benches, and at the CPE top a full RE buffer, which the channel read
   hold should prevent, and 8 reads in flight, which the channel count no longer lets the
   reads reach. The MVE reading a group's parameters in the cycle after their broadcast
   (both tops), and in the handset the QRD holding 16 groups, the R inversion holding
   three and the selector held or full, are listed as unreachable from latency and
   interval bounds, not from a proof (verification document, Cover points).
   `test_top_cpe[qrd_slots_full]` fills the QRD with no margin, and
   `test_top_cpe[both_detectors_write]` has both detectors write the reorder buffer in one
   cycle only across the gap before a job's second group. Both fail if the latencies move.
7. Five mutants (M01, M07, M14, M20, M28) are proved equivalent by eqy at reduced array
   sizes (NR 2 and NT_MAX 2 or 4), and each proof file says why these sizes are enough.
   M31 is waived, because a proof over a whole K-best level does not finish in CI time. A
   waived or proved mutant runs the handset tests only.
8. The K-best sorter engine of an RE is implied by the RE issue's intervals and not
   carried in the tag, so only the engine-busy assertion of `pmd_kbest_sorter_checker`
   would see a mismatch.
9. An aborted group still passes through the QRD and the R inversion before its context
   is released, about 540 cycles in the handset (QRD latency 463 cycles and R inversion
   latency 75 to 78, from `test_qrd` and `test_rinv`).
10. The CPE DMA does not read ahead across jobs, so a job runs below one RE every 8 cycles
    unless it has enough groups to hide one read latency and the write of its last status
    block (interface specification, Abort in the CPE).
11. An abort while the DMA offers a header that ingest has not taken (design review CR1)
    is reached by `test_ingest` abort_flush only, never at the CPE top, and the interface
    specification does not rule it out there. The stalls seen at the CPE top fit an ingest
    that stops only between REs (verification document, CPE top-level tests). With 8
    antennas an RE is 4 beats and every payload a multiple of 4 beats, so at such a stop
    the two beats in ingest's input buffer are never the last of a packet, and the beat
    offered behind them is never a header.
12. The CPE port monitor takes the LLR lines from the model, so it judges only groups that
    the model predicts, and in a group of an aborted job only the lines issued by then.
    `test_top_cpe[completion_after_last_response]` also checks the order on the ports.
13. The AXI rules are proved unit by unit on the DMA's engines, ring reader and arbiter,
    each under the others' assertions, and the packer's RE order on its drain alone. The
    assembled AXI port, the converters' write order and the detectors' tags are therefore
    checked in simulation only. The context and packer proofs are of the handset build.
14. The nets above 2,000 loads in the synthesized tops are kept until their units are laid
    out (Timing in the microarchitecture document). Apart from `rst_n` they are at most a
    few gates from flops, and for `prep_take` of the R inversion no fix has been chosen. It
    had 6,172 loads in the previous CPE netlist and is not among the ten nets with the most
    loads of the current one. The RE issue decides each issue in the cycle in which it reads
    the RE buffer's macros, and its own layout has +271.9 ps of setup slack at the slow
    corner (`make pnr SYNTH_TOP=pmd_re_issue_syn`), on a path from the abort input through
    the bank select to a read-enable latch (results document, Layout).
15. The gate-level runs simulate the synthesized netlists of both tops without delays, each
    under one top-level case and from X, and no routed netlist has been simulated (results
    document, Gate-level runs).
16. The K-best clock gate opens for a K-best group at the R inversion's input, 75 to 78
    cycles in the handset and 273 to 280 in the CPE before the group's parameter
    broadcast, so the gated domain idles that long (design review AR7). Its power has not
    been estimated.
17. The clock gate's scan-enable pin carries the functional force of the K-best clock and
    the reset (`pmd_clock_gate`), so a scan insertion that takes over that pin must move
    both onto the enable.
18. The write queue of the DMA write burst issue (`u_write_queue`, eight deep) is never
    filled in any test, so `a_push_not_full` of `pmd_dma_write_fifo_checker` is not
    exercised at that bound. The cover point `c_full` counts all six FIFOs of a build
    together and is hit by the others.
19. `test_top_cpe[re_room_threshold_in_flight]` holds a channel read at the threshold of
    the channel read hold with 6 stream beats in flight and no RE read out. A scratch copy
    with no spare REs fails it on `a_re_payload_room`, but copies with 1 or 2 spare REs
    pass, so no top-level case shows that the hold needs more than one of the 3 spare REs
    of the RTL (design review HR1). The case sizes its second job from the REs that the
    first job leaves free, and fails if the output path takes a count that does not fit.
20. The CPE rate figures run from the status block response of a job's first group to that
    of its last, and these responses move by up to 8 cycles with the LLR buffer's placement.
    A status block follows the write response of its group's last LLR burst, and a burst
    starts only when all its data is in the DMA, so a 4 KB boundary in the first or last
    group changes that group's last burst. At read latency 128 the K=8 job of
    `test_top_cpe[throughput_kbest8_slow_read]`, whose LLR buffer starts 0xFF0 into its
    page, takes 2,881 cycles where 2,880 meet the target (8.003), with its 384 REs issued
    exactly 8 cycles apart, and the case fails on a longer span. On scratch copies of that
    case that moved only its LLR buffer, the span was 2,880 cycles wherever neither end
    group meets a boundary, 2,874 to 2,881 with a boundary in the first group, and 2,887
    (8.019) at offsets 0x800 and 0xA00, where the last group's final burst is 15 beats. A
    64-group job measured 12,096 cycles (8.000) at two placements. The placements follow
    from the seed, so under another `PMD_SEED` a rate case can miss its target on
    placement alone.
21. The RANK_DEFICIENT capture figures are the highest found at the points of `make
    rank-sweep` that the verification document lists, which are a small part of the cross
    of group sizes, K, modulations, read latencies, layer counts and positions, and no
    bound is proved. The CPE's worst, 1,775 cycles from the last beat of the group's
    reads, leaves 225 cycles of margin. QPSK and 16-QAM at read latency 128 in the CPE's
    default cross (72 of its 324 points) were not run on the release RTL.
22. The one-cycle reset sweeps cover one job shape per detector and build on one seed
    (1-RB groups at 4 layers, 16-QAM and K=8 in the handset, 2-RB groups at 8 layers,
    64-QAM and K=8 in the CPE), so K=16, other layer counts, input stalls and LLR
    backpressure are not swept. In the CPE they read two of their aimed moments from the
    bound checkers, so they do not run on a netlist.
