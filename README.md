# Pocono-MIMO soft-output MIMO detector

Pocono-MIMO is an adaptive soft-output MIMO detector for the inner receiver of a modem. It
sits between a channel estimator and an LDPC rate-recovery path. For every resource-block
group it runs a sorted MMSE-extended QR decomposition, chooses between a K-best list
sphere detector and an LMMSE detector, and delivers clipped 8-bit max-log LLRs with a
status word per group. The block is written in SystemVerilog for one 425 MHz clock on
ASAP7.

```
  ch_t*  ──┐                                        group contexts (32)
  re_t*  ──┼─> ingest ──> QRD ──> select ──> rinv ──────────┐ F, R, scales, perm
           │   (exponent,                                   │
           │    RE buffer) ──> RE issue ──> MVE ────────────┴─┬─> LMMSE LLR ─────────┬─> pack ──> llr_t*
           │                                                  └─> K-best ─> list LLR ┘    │
  APB ─────┴─> regs <──> job queue <─────────── group status ──────────────────────────────┘  irq
```

## Features

- Handset top `pmd_top_hs`: 4 receive antennas, 1 to 4 layers, channel and RE packets on
  64-bit AXI4-Stream, LLRs on a 64-bit AXI4-Stream with backpressure, APB4 registers and
  an interrupt.
- QPSK, 16-QAM and 64-QAM; groups of 1 to 4 RBs (12 to 48 REs).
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
- Register header for software in `sw/pmd_regs.h`.

The arithmetic is bit-true to `doc/algorithm.rst`, and the RTL's LLRs equal the NumPy
fixed-point model's in `dv/model`.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | Ports, packets, LLR stream, descriptor, registers, faults, resets |
| `doc/algorithm.rst` | Bit-true arithmetic of every unit |
| `doc/design.rst` | Microarchitecture, latencies and RE-path rules |
| `doc/design_review.rst` | Review findings with their fixes and covering tests |
| `doc/verification.rst` | Test plan, what each test checks, proofs and mutants |

## Building and testing

You need Verilator 5, Yosys with the slang frontend, slang, SymbiYosys, Verible and
Python 3.11 with the packages in `dv/requirements.txt`. The OpenROAD flow scripts with
ASAP7 (`$FLOW_HOME`) are needed for synthesis and layout only.

| Command | What it runs |
| --- | --- |
| `make test` | Unit, top-level and model tests (pytest, cocotb on Verilator) |
| `make lint` | Verible format check, Verilator `-Wall` and slang on `rtl/pmd_hs.f` |
| `make elab` | Yosys elaboration: latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs in `dv/formal` |
| `make mutants` | The mutant table in `dv/mutants`, each fault against its unit test and each survivor against its eqy proof |
| `make coverage` | `make test` with line and branch coverage |
| `make accuracy` | Uncoded BER of the fixed-point model against the float64 model |
| `make synth SYNTH_TOP=...` | OpenROAD flow synthesis at 425 MHz on ASAP7 |
| `make pnr SYNTH_TOP=...` | OpenROAD flow through routing |

`bash .ci/run` installs the Python packages and runs `make lint`, `make elab`,
`make formal`, `make test` and `make mutants`.

## Measured results

Each figure names the command that measured it. Targets are the requirements'.

| Quantity | Target | Measured | Measured by |
| --- | --- | --- | --- |
| RE rate, LMMSE, 4 layers, 12-RE groups, 64-QAM and QPSK | 4 cycles per RE | 4.000 | `make test` (`test_top_hs[throughput_64qam]`, `[throughput_qpsk]`) |
| RE rate, K-best K=8, 64-QAM | 4 cycles per RE | 4.000 | `make test` (`test_top_hs[throughput_kbest8]`) |
| RE rate, K-best K=16, 16-QAM | 8 cycles per RE | 8.000 | `make test` (`test_top_hs[throughput_kbest16]`) |
| RE rate of an LMMSE job straight after a K=16 job | 4 cycles per RE | 4 or less (asserted) | `make test` (`test_top_hs[throughput_kbest16_then_lmmse]`) |
| LLRs of `pmd_top_hs` against the fixed-point model | equal | equal in every top-level case | `make test` (`test_top_hs`) |
| LLR scale of the fixed-point model against float max-log, 4x4 16-QAM | slope 1 | 1.003 (LMMSE), 0.999 (K-best) | `make test` (`test_llr_scale`) |
| BER gap to float64 max-log at 1e-3, 4x4, 3 modulations, 2 detectors, 3 channels | 0.3 dB | -0.07 to +0.07 dB | `make accuracy ACCURACY_ARGS="--build hs"` |
| The same for the 8x8 model | 0.3 dB | -0.05 to +0.19 dB | `make accuracy ACCURACY_ARGS="--build cpe --no-ml"` |
| Fault capture after the faulty input, worst case measured | 2,000 cycles | 1,219 | `make test` (`test_top_hs[fault_capture_latency]`) |
| QRD initiation interval, handset / CPE | 48 / 192 cycles | 40 / 144 | `make test` (`test_qrd`) |
| Job queue neither loses nor duplicates a completion | proof | proved (k-induction) | `make formal` |
| Mutants killed or proved equivalent | 30, at most 2 waived | 23 killed, 6 proved, 1 waived | `make mutants` |
| Setup slack at 425 MHz, slow corner, after synthesis | 0 ps or more | see below | `make synth` |

Synthesis of single units through their test wrappers, before placement:

| Unit (handset parameters) | Cells | Worst setup slack | Command |
| --- | --- | --- | --- |
| `pmd_select` | 10k | +366 ps | `make synth SYNTH_TOP=pmd_select_tb` |
| `pmd_rinv` | 96k | +385 ps | `make synth SYNTH_TOP=pmd_rinv_tb` |
| `pmd_mve` | 73k | +542 ps | `make synth SYNTH_TOP=pmd_mve_tb` |
| `pmd_kbest_level` (one of eight levels) | 160k | +568 ps | `make synth SYNTH_TOP=pmd_kbest_level` |
| `pmd_qrd` | 483k | +487 ps | `make synth SYNTH_TOP=pmd_qrd_tb SYNTH_MEMORY_MAX_BITS=8192` |

Layout of one unit through the stock flow, with the same configuration and constraints:

| Unit | Cells | Router DRC | Setup slack slow / fast | Hold slack slow / fast | Command |
| --- | --- | --- | --- | --- | --- |
| `pmd_select` (handset) | 10k | 0, no unrouted net | +603 / +831 ps | +30 / +52 ps | `make pnr SYNTH_TOP=pmd_select_tb CORE_UTILIZATION=30` |

Each run names the unit's sources and its test wrapper in `SYNTH_FILES`. The test
wrappers have wide flat ports, so the pin count sets the die size of `pmd_select_tb`. The whole handset
top has not been synthesized or laid out (see the known issues).

## Known issues

The test suite passes with these items open. Each has its reason.

1. The CPE top (`pmd_top_cpe`) and its AXI4 DMA master (`pmd_dma`) are not built. The CPE
   parameters of every unit are tested at unit level, and the 8x8 arithmetic in the model,
   but no CPE build is shipped, so review finding DR7 is open.
2. An abort of a job whose input ingest has partly read is built but not tested at the top
   level, because the transaction model does not predict which of its groups were read.
   The unit benches of the job queue, ingest and packer tie the abort inputs off, so the
   abort paths are checked only by the top-level cases and the bound checkers.
3. Of the units, only `pmd_select` has been laid out (see the results). `make pnr` of
   `pmd_lmmse_llr_tb` reached detailed routing and was killed when the machine ran out of
   memory while other builds ran, and no other unit has been tried. `make synth` of the
   whole handset top has not been run, and neither has the gate-level simulation of a
   routed netlist. The full design is far above 40,000 cells and must be laid out unit by
   unit.
4. The RAM wrappers always use their behavioural model, so every array, including the RE
   buffer, the reorder buffer and the QRD row stores, synthesizes to flops. Mapping to the
   ASAP7 fakeram and fakeregfile macros is not written.
5. Area is far above the review's estimate: one K-best level is 160k cells after synthesis,
   so the eight handset levels are estimated above one million cells, and the QRD is
   483k cells with its arrays in flops.
6. `make coverage` has not been run, so the 90 % line and branch target is not shown, and
   coverage is not part of CI.
7. Six of the 30 mutants are proved equivalent by eqy at reduced array sizes, not at the
   shipped sizes. Each proof file gives its sizes and why they are enough. M31 is waived,
   because its extra pipeline beat after reset is dropped by idle sorters and a proof over
   a whole K-best level does not finish in CI time. A waived or proved mutant runs the
   handset tests only. `make mutants` took 18 minutes with four workers on the shared
   machine, and it has not been timed with six workers on an idle one.
8. The accuracy study compares hard decisions only, so it cannot see an error in LLR
   magnitudes. LLR scale is checked separately, for 4x4 16-QAM only, by
   `dv/tests/model/test_llr_scale.py`.
9. The K-best sorter engine of an RE is implied by the RE issue's intervals and not
   carried in the tag. Only the engine-busy assertion in the K-best checker would see a
   mismatch.
10. With random initial state the bound checkers can fire at time zero, before reset. The
    top-level testbench holds reset from time zero.
11. A table write racing with a group that reads it, and a completion push and pop in one
    cycle, are not tested at the top level.
12. `test_top_hs[abort_running]` expects ABORTED for every group whose status beat ends
    after the abort. If the beat on offer at the abort were an OK status beat, the
    specification sends it unchanged and the test would fail. The fixed seeds do not hit
    this case.
13. An aborted group still passes through the QRD and R inversion before its context is
    released, about 460 cycles in the handset.
