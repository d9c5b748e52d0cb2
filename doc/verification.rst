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

================================ ==============================================================
File                             Checks
================================ ==============================================================
``dv/tests/model/test_reference.py`` Float references: unitary Q, K-best with a full list equal to
                                 exhaustive max-log, 38.211 labels, Kronecker correlation
``dv/tests/model/test_fixed.py`` Fixed-point model: word bounds, QRD against scipy within the
                                 orthonormality bound, reciprocal bound, survivor tie order,
                                 LMMSE against float, clamp and saturation rules
``dv/tests/top/test_txn.py``     Job rules of the transaction model without a simulator
================================ ==============================================================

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
``throughput_64qam``, ``throughput_qpsk``, Cycles per RE over a 40-group job of 12-RE groups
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

The mutant table ``dv/mutants/mutants.tsv`` holds 30 one-line faults in the unit RTL. A
row gives the file and line, the kind (control or data), the old and the new text, and
the unit test file that must catch the fault. ``dv/mutants/draw.py`` draws the lines with
``shuf`` and a fixed random source, half of them from control logic, and takes each fault
from a fixed operator list. Rows are drawn once and are never redrawn or edited, and the
table is committed before a new row runs. A row leaves the table only if its mutant does
not build or its line is gone. It then moves to ``dv/mutants/removed.tsv`` with the
reason, and a later draw adds its replacement.

``make mutants`` applies each mutant to a copy of the tree, on the line with the row's
old text that lies nearest its drawn line number, and runs the row's test file on that
copy. The handset tests run first and stop at the first failure. A survivor that has
neither a proof nor a waiver then runs the CPE tests and the checker probes of the file.
One of these kills the mutant:

- a failing cocotb test, including its cycle watchdog;
- a bound assertion;
- a checker probe that no longer fires.

Mutants run side by side, one per CPU and at most six (``MUTANTS_ARGS="--jobs 4"`` sets
fewer). A mutant that does not build, a test run past 900 s and a proof past 600 s each
fail the run, and none of them counts as a kill.

A handset survivor with an eqy script in ``dv/mutants/equivalence`` must be proved
equivalent. The script names the reduced parameters it runs at and the reason they are
enough. Every partition is proved by the sby strategy with ``abc pdr``. The sat strategy
is not used, because it passed a non-equivalent control. The same script also runs
against the row's control in ``controls.tsv``, another edit of the unit that does change
its outputs, and it must end there in a counterexample. A proof that cannot fail on the
control proves nothing, so the mutant then counts as unproved.

``make mutants`` passes when every row is killed, proved or waived. At most two rows may
be waived, each with its reason in ``dv/mutants/waivers.tsv``.

Results
~~~~~~~

======= =========================== ==================================================
Outcome Mutants                     Means
======= =========================== ==================================================
Killed  23 rows                     The first failing test is shown as the run goes
Proved  M01, M07, M14, M20, M28,    eqy proof passes and its control fails
        M34
Waived  M31                         Handset tests pass, reason in ``waivers.tsv``
======= =========================== ==================================================

======= ================= ============================================= ======================
Mutant  Unit              Fault                                         Proof parameters
======= ================= ============================================= ======================
M01     ``pmd_rinv``      An extra pass of the minimum tree writes an   NR 2, NT_MAX 4
                          entry that no output reads
M07     ``pmd_qrd_step``  ``done_valid[0]`` is driven high, and no      NR 2, NT_MAX 2, STEP 0
                          reader indexes level 0
M14     ``pmd_mve``       The result tag also loads in cycles without   NR 2, NT_MAX 2
                          ``out.valid``
M20     ``pmd_list_llr``  An extra pass of the reset loop writes past   NR 2, NT_MAX 2
                          the slot arrays
M28     ``pmd_lmmse_llr`` An extra pass of the scale loop writes past   NR 2, NT_MAX 2
                          ``s8_product``
M34     ``pmd_qrd_step``  ``<<<`` in place of ``<<`` on an unsigned     NR 2, NT_MAX 2, STEP 0
                          operand
======= ================= ============================================= ======================

``make mutants MUTANTS_ARGS="--jobs 4"`` passed in 18 minutes on the shared 8-core
machine while other jobs kept its load between 8 and 19. The six proof rows took 3 to 10
minutes each, proof and control included, which is more than half of the time of all
rows together. A run with the default six workers on an idle machine has not been timed.

M31 sets ``s1.valid`` of ``pmd_kbest_expand`` in reset. The single beat that follows
reset carries no start and reaches sorter engines that are idle, so it is dropped. It
passed the handset and the CPE tests and the checker probes of ``test_kbest``. A proof
over one K-best level did not finish in CI time, so the row is waived.

Four drawn rows did not build and were moved to ``removed.tsv``: M05 and M11 (Verilator
width and range errors), M16 (the latency constant wraps, and slang rejects the array
widths) and M30 (a generate loop past its arrays). M31 to M34 replaced them.

Adding rows
~~~~~~~~~~~

To draw rows for a unit that has none, name its files and its test, for example::

    dv/mutants/draw.py --count 6 --files rtl/pmd_dma*.sv --test dv/tests/unit/test_dma.py

The new rows take the next free IDs after both tables, half of them control lines, and
no line of a kept or removed row is drawn again. The existing rows are not touched.
Commit the table before you run the new rows with ``make mutants MUTANTS_ARGS="--only
M35 M36"``, then add a killing test, a proof or a waiver for each survivor.

Coverage
--------

``make coverage`` reruns the tests with Verilator line and user coverage, reports line
and branch totals over ``rtl/`` and the checkers' cover points, and fails below 90 %.
