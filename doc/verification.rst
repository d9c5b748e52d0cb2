Verification
============

The block is verified against one fixed-point transaction model written from the
specification by engineers who did not read the RTL. Expected values in every test come
from that model (``dv/model/pmd_model/fixed.py`` for arithmetic, ``txn.py`` for jobs,
packets and registers) or from the float64 references in ``reference.py``, never from the
design. Where the model and the RTL disagreed, the specification decided which was fixed.

Tests run on Verilator through cocotb, with cocotbext-apb and cocotbext-axi at the top.
Every build compiles the bound checkers (``dv/sva``) with assertions on, starts from
random initial state (``--x-initial unique`` and ``+verilator+rand+reset+2``), and uses a
fixed seed per build that ``PMD_SEED`` overrides. Every test has a cycle watchdog, and a
time-out fails the test.

Models
------

====================================== ==============================================================
File                                   Checks
====================================== ==============================================================
``dv/tests/model/test_reference.py``   Float references: unitary Q, K-best with a full list equal to
                                       exhaustive max-log, 38.211 labels, Kronecker correlation
``dv/tests/model/test_fixed.py``       Fixed-point model: word bounds, QRD against scipy within the
                                       orthonormality bound, reciprocal bound, survivor tie order,
                                       LMMSE against float, clamp and saturation rules
``dv/tests/top/test_txn.py``           Job rules of the transaction model without a simulator
====================================== ==============================================================

Unit tests
----------

Each hard unit has a testbench of its own in ``dv/tests/unit``, run for the handset and
the CPE parameters.

======================= ====================================================================
Test                    Stimulus and checks
======================= ====================================================================
``test_regs``           Register map and reset values, strobes, PSLVERR, commands, faults and
                        interrupts with set and clear in one cycle, counters, statistics,
                        ring registers, an access in the first cycle after reset
``test_job_queue``      Random submit, status and pop against the queue model, full queue,
                        placeholders, abort before, at and after the last status beat, reset
``test_ingest``         Random jobs with resync cases (stray, surplus, missing, short and
                        long packets, wrong type), sustained group rate, context, credit and
                        RE buffer limits, reset in mid-packet; values against the model
``test_qrd``            Bit-exact R, Q1H and perm for every layer count and channel type,
                        singular channels, zero layer, rank threshold, initiation interval,
                        random handshakes, reset, and checker probes
``test_recip``          Every 16-bit mantissa, edge values and random inputs
``test_select``         Random groups and tables, threshold boundaries, throughput
``test_rinv``           Every broadcast field for every shape and detector, interval, reset
``test_mve``            Both detectors' shifts, limits, full rate, read after broadcast
``test_lmmse_llr``      Every modulation and layer count, non-Gray labels, full rate
``test_kbest``          Survivors of every level for K of 1, 2, 8, 9 and 16, identical
                        PEDs, zero layers, word limits, class changes, clock gating
``test_list_llr``       Random unsorted lists, every modulation and layer count
``test_pack``           Backpressure, detectors overtaking in the reorder buffer, missing
                        hypotheses with a gain below one, zero layers, MALFORMED groups
``test_dma_read``       CPE only. Ring fetch at sizes 1 and 256 with wrap, RING_TAIL writes
                        during a fetch, slot and enable changes, a failed descriptor read and
                        its restart, group reads against memory with throttled AR and R,
                        read errors, 4 KB splits, sustained rate at read latency 64 and 128,
                        abort in mid-job, reset in mid-traffic, fault merge order
``test_dma_write``      CPE write engine against a small AXI write slave: LLR layout and
                        padding for every modulation and layer count, large group indices,
                        4 KB splits, held responses, SLVERR on LLR bursts and status blocks,
                        aborted groups, throttled channels, reset in mid-burst, an access in
                        the first cycle after reset, sustained rate
``test_ram``            Random reads and writes of both wrappers against a dictionary, read
                        during write, for flop shapes and macro shapes tiled in depth and
                        width, with the tile grid checked against an independent choice of
                        macro, and checker probes
======================= ====================================================================

Top-level tests
---------------

``dv/tests/top/test_top_hs.py`` drives ``pmd_top_hs`` through its ports only. Each case
compares every LLR and status beat bit for bit with the transaction model, checks every
LLR against the clip, and checks completion records, fault capture and counters.

======================================== ==========================================================
Case                                     Purpose
======================================== ==========================================================
``random_qpsk``, ``random_16qam``,       Random jobs, layers, group sizes, detectors, labels,
``random_64qam``                         thresholds, gain and clip on Kronecker channels, with
                                         random valid and ready
``singular_channel``, ``sigma_zero``,    Corner cases of the fault table
``zero_energy_layer``,
``saturated_inputs``, ``y_overflow``
``malformed_resync``, ``stray_packet``,  Packet matching and placeholders (DR6, second review 1
``surplus_packet``,                      and 2)
``last_job_without_groups``,
``placeholders_then_submit``,
``duplicate_job_id``,
``queued_job_rejected``
``queued_job_aborted``,                  Abort (DR9, second review 5)
``abort_running``,
``abort_started_idle``,
``abort_all_then_clean``
``fault_capture_latency``,               Every fault captured within 2,000 cycles (DR10)
``fault_capture_abort``
``reset_mid_traffic``                    Reset with traffic on every port, then an access and a
                                         beat in the first cycle after reset (DR8)
``submit_overflow``                      Submit with four slots taken (DR9)
``throughput_64qam``,                    Cycles per RE over a 40-group job of 12-RE groups
``throughput_qpsk``,
``throughput_kbest8``,
``throughput_kbest16``
``long_backpressure``                    Output held off while many groups are in the block (DR1)
``kbest_forced``, ``kbest_k_sequence``,  K-best at every K class, falling K, modulation and
``kbest_mixed_backpressure``             layers back to back (DR2), detectors alternating under
                                         backpressure (DR1)
======================================== ==========================================================

Proofs
------

``make formal`` runs ``dv/formal/pmd_job_queue.sby``. It proves with k-induction
(smtbmc and bitwuzla, induction depth 2, so the proof is unbounded) that every accepted
submit yields exactly one completion record, in submit order, with its code and bad-group
count, for the handset and CPE parameters, and a cover task reaches every cover point.
The same properties run as concurrent SVA in the bound checker in every simulation.

Mutants
-------

``dv/mutants/draw.py`` drew 30 lines once with ``shuf`` and a fixed random source, half
from control logic, and picked each fault from a fixed operator list. The table
``dv/mutants/mutants.tsv`` was committed before any run. ``make mutants`` applies each
mutant to a copy of the tree and runs the unit test named in its row. A failing test, an
assertion or the cycle watchdog kills a mutant, and a mutant that does not build leaves
the count without being a kill. Waivers go in ``dv/mutants/waivers.tsv`` with a reason,
two at most.

Coverage
--------

``make coverage`` reruns the tests with Verilator line and user coverage, reports line
and branch totals over ``rtl/`` and the checkers' cover points, and fails below 90 %.
