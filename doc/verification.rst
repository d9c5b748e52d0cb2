Verification
============

The block is verified against one fixed-point transaction model, written from the
specification and not from the RTL. Expected values in every test come
from that model (``dv/model/pmd_model/fixed.py`` for arithmetic, ``txn.py`` for jobs,
packets and registers) or from the float64 references in ``reference.py``, never from the
design. The CPE model (``cpe.py``) adds the DMA to the handset rules. It reads every
group's packets from the memory image and predicts every line that the write engine
stores. Where the model and the RTL disagreed, the specification decided which was fixed.

Tests run on Verilator through cocotb, with cocotbext-apb and cocotbext-axi at the top.
Every RTL build compiles the bound checkers (``dv/sva``) with assertions on, starts from
random initial state (``--x-initial unique`` and ``+verilator+rand+reset+2``), and uses a
fixed seed per build that ``PMD_SEED`` overrides. Every test has a cycle watchdog, and a
time-out fails the test.

A case that fails on a listed known issue carries a ``known_issue`` mark with its reason
and still runs. The check of the figure that the issue names is the case's last step and
raises ``pmd_sim.KnownShortfall``, and the mark turns only that exception into an expected
failure. A wrong LLR, a lost record, a time-out, a checker failure or a violation noted by
the environment fails the run as in any other case, and a marked case that passes is
reported as XPASS so that its mark can be removed. The check raises the exception only
while the figure stays within what the issue records, so ``throughput_kbest8_slow_read``
fails on a span of more than 2,881 cycles. ``pmd_sim.run`` passes the exception on only
for the cocotb test that the case names, and counts that of any other test that the
runner starts, for example through ``COCOTB_TEST_FILTER``, as a failure.

The top-level and unit testbenches hold the RTL in reset from time zero until the test
has driven ``rst_n`` low for a clock edge. A flop that is initialized to 0 at time
zero and set by the first clock edge with ``rst_n`` low gates the testbench's ``rst_n``
into the reset of everything below it, so the checkers never judge the random state
before the first reset, whatever value ``rst_n`` starts with. The checkers themselves are
not relaxed for this. Note that Verilator takes a clock whose random initial value is 1
as a rising edge at the first evaluation, before a test can drive ``rst_n``.

The interface specification (Reset) holds only the top-level ports still in reset, so the
checkers judge those ports in reset and every signal inside the block only out of its
unit's reset. The job start ready of ingest, the read grants of the DMA arbiter and the
register file's command lines are therefore not judged in reset, nor are the ingest
streams and the packer's LLR stream in the CPE, where they run between ingest or the
packer and the DMA. The unit benches of ingest, the QRD and the DMA write engine likewise
leave the readies of internal interfaces unchecked in reset.

A reset may last a single cycle (interface specification, Reset). The checkers' default
disable covers every cycle with ``rst_n`` low and every multi-cycle attempt (``|=>``,
``##N``) that spans one, which Verilator 5.052 with ``--assert`` disables as well. It does
not cover a look-back from the first cycle after a reset, where ``$past``, ``$fell``,
``$rose``, ``$stable`` and ``$changed`` read the values sampled at the reset edge, which
are those from before the reset. In the K-best domain the same holds at the first gated
edge after reset. Every look-back that can reach a reset edge therefore takes ``rst_n`` as
well. A comparison across the edge is not judged (``$past(rst_n)`` in the antecedent),
and a registered signal or pulse that must follow an event is expected at its reset value,
because an event in a reset cycle does not count (``$past(rst_n && event)``). The
checkers' own history flops are reset with their unit or load ``rst_n`` with the value
that they record.

A top-level build takes its checkers from ``dv/sva/pmd_sva.f``, and ``pmd_sim.py`` fails
the build with an error when that list is missing. A unit bench names its checker files
itself, and a missing one fails its build. Only the gate-level runs leave the checkers
out (Gate-level runs).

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
``dv/tests/model/test_llr_scale.py``   Magnitude and sign of the fixed-point LLRs against the float
                                       max-log LLRs times the gain, both builds, every modulation,
                                       both detectors, three channels, two SNRs, and the error of
                                       sigma_e over the same grid (see LLR scale)
``dv/tests/model/test_llr_slope.py``   Slope of the unclipped 4x4 LLRs of both detectors against
                                       the float max-log LLRs at unit gain, within 5 % of one, at
                                       one SNR per modulation on uncorrelated channels
``dv/tests/top/test_txn.py``           Job rules of the transaction model without a simulator,
                                       including the outcomes an abort of a running job may have
``dv/tests/top/test_cpe_txn.py``       DMA rules of the CPE model (``cpe.py``): group geometry, memory
                                       decoding against the handset packets, ring fetch and wrap,
                                       halts, bus errors on reads and writes, abort settling, and the
                                       CPE port monitor's status block order fed good and bad write
                                       sequences
====================================== ==============================================================

LLR scale
~~~~~~~~~

The arithmetic specification makes the packer's output the max-log LLR in natural-log
units times the gain, rounded to an integer and clamped to the clip. The internal LLRs of
both detectors carry 4 fraction bits, and the packer multiplies them by the gain (8
fraction bits) and drops 12 bits. ``test_llr_scale`` checks this relation on the
fixed-point model. The model and the float reference of the same detector (LMMSE, or
K-best with the K of the accuracy study, 8 or 16 for 64-QAM) are given the same 16-bit H
and y, at 2048 per unit amplitude, and the same 20-bit sigma. Each output LLR F is
compared with X, the float LLR times the gain, both in output LSBs, at a clip of 127.
Exhaustive ML is not the reference here, because a K-best list LLR differs from the full
max-log LLR by design.

The grid is both builds, every modulation, both detectors and the uncorrelated, 5-degree
and 2-degree channels of the Kronecker model, each at two SNRs: the float model's SNR at
BER 1e-3 as ``make accuracy`` finds it, rounded to 0.5 dB, and 6 dB above that. Both SNRs
are run at gain 1, where an LSB is one natural-log unit and LLRs from 8 to 118.5 units
are compared. The operating point is also run at gain 8, the gain of the accuracy study,
which compares LLRs from 1 to 14.8 units. Gain 8 is not run 6 dB above the operating
point, where so few LLRs fall below its clip that some points would need more than ten
thousand groups. One-RB groups are drawn on seed 1, 16 at a time, until every gain has
1,000 ratios.

=================== ============================= ===============================================
Quantity            Limit                         Reason
=================== ============================= ===============================================
LLRs compared       8 <= abs(X) <= 118.5 LSBs,    The output rounding of half an LSB moves a ratio
                    and the float list holds both by at most 1/16 at 8 LSBs, which is inside the
                    hypotheses                    band below. Above 127 / 1.0715 a fixed value
                                                  inside the band could reach the clip. The set is
                                                  chosen on X alone, so a fixed LLR that is clipped
                                                  or missing a hypothesis still counts.
Median of F / X     0.9333 to 1.0715              Max-log LLRs scale with 1 / sigma^2, so a common
                                                  factor r on the LLRs is what a detector gives
                                                  with its noise variance off by 10 log10 r dB.
                                                  The requirement allows the fixed-point model
                                                  0.3 dB against the float model.
Sign reversals      At most 1e-3 of the LLRs with Neither the rounding nor a scale inside the
                    abs(X) >= 8 LSBs, clipped and band can reverse such an LLR, so a reversal is
                    missing ones included         a different decision (another K-best list or
                                                  another slice). At the operating point a
                                                  reversal rate of the target BER would add as
                                                  many errors as the float model makes. The BER
                                                  comparison of ``make accuracy`` judges hard
                                                  decisions more finely.
Ratios              1,000 per gain and SNR, in at The median's standard error is then far inside
                    most 4,096 groups             the band. A point with fewer ratios fails.
=================== ============================= ===============================================

The 5th and 95th percentiles of F / X are printed and written to the accuracy results,
but they are not judged. The median does not see an error that only a minority of the
LLRs carry, for example the groups of one shared exponent.

Every LLR of a group scales with the inverse square of sigma_e, so an error in sigma_e
moves all of them together. ``test_sigma_e_precision_over_grid`` therefore checks sigma_e
itself at every point of the grid in both builds. It draws the first 4,096 groups of each
point exactly as the scale check does, which holds every group that the check can run
there, and requires ``sigma_e / 64`` to lie within 1 % of ``sigma * 2^e * KM / 2^22``, the
value before rounding in units of Hc. A sigma_e rounded to a whole number of Hc units can
be off by 0.5, which is more than 1 % of any value below 50.

``make accuracy`` runs the whole grid of 72 points, after the BER search of each
configuration and at the operating point which that search has just found, and fails
when a point misses the criterion. ``make accuracy ACCURACY_ARGS="--no-ml --llr-only"``
searches the float operating points and runs the grid without the fixed-point BER. CI
runs a subset as 27 test items of ``make test``: 12 configurations, in which every build
and detector meets each modulation once and each channel once, at both SNRs, the 64-QAM
LMMSE points on 2-degree channels 6 dB above the operating point, where sigma_e is
smallest, in both builds, and the sigma_e check of each build. The operating points are
typed into the test from a ``make accuracy`` run on seed 1, and every point of the subset
needs at most 368 groups. The 2-degree K-best points of the 8x8 model at 16-QAM and
64-QAM, which need 1,072 to 2,240 groups, are among those left out. The 27 items took
20 s of CPU time and 166 MB in one process
(``python3 -m pytest dv/tests/model/test_llr_scale.py``). The worst relative error of
sigma_e that they found is 0.06 % in the 4x4 grid and 0.17 % in the 8x8 grid.

The whole grid, run by ``make accuracy ACCURACY_ARGS="--no-ml --llr-only"`` in 5 minutes
with two configurations at a time, found the operating points that the test holds. Its
results:

========== ====== ================ ===================
Detector   Gain   Points that meet Medians of those
========== ====== ================ ===================
LMMSE      1      36 of 36         0.9993 to 1.0118
LMMSE      8      18 of 18         0.9994 to 1.0211
K-best     1      36 of 36         0.9995 to 1.0010
K-best     8      18 of 18         0.9985 to 1.0040
========== ====== ================ ===================

Signs differed only at K-best points of the 8x8 model, on 2-degree channels at 16-QAM and
64-QAM and on 5-degree channels at 64-QAM. The largest share was 14 of 55,277 LLRs
(64-QAM, 5-degree, 24.0 dB, gain 8). The lowest 5th percentiles, 0.815 to 0.877, are
those of 64-QAM on 2-degree channels in the 8x8 model.

Unit tests
----------

Each hard unit has a testbench of its own in ``dv/tests/unit``, run for the handset and
the CPE parameters wherever the unit has both. The DMA benches run the CPE parameters
only, and the reciprocal, clock gate and RAM benches do not depend on the build. The
ingest, packer, register file and job queue benches also run the handset parameters
without the DMA, as ``pmd_top_hs`` builds these units.

The first test of every unit simulation checks the reset from time zero before it starts
the clock (``dv/tests/pmd_reset.py``). It sets ``rst_n`` high before the first
evaluation, so that a rising edge at that evaluation sees it high, keeps it high for one
time step, and fails unless the bench's gated reset and every ``rst_n`` below the bench's
top level still read 0. Later tests of the same simulation start from the state that the
test before left, so the check is made once per simulation. The RAM wrappers have no
reset, so their benches have nothing to hold and make no such check. The top-level
testbenches are not checked this way.

Every bench that builds a RAM wrapper binds ``pmd_ram_checker``. Out of reset it fails a
simulation in which a ``pmd_ram_1r1w`` reads the word that it writes in the same cycle,
because the macros leave that read undefined, and it compares every read with its own copy
of the words written. No instance is excused. Reads in reset are not judged, because their
data are discarded: every valid behind a RAM is reset, and no RAM holds control state that
is read before it is written. In reset the enables can come from control flops that still
hold their power-up values, and the QRD row stores, whose read enable is a flop, can read
at the first reset edge. The address checks skip the reset edges as well, but a write in
reset still updates the checker's copy, because it changes the word.

The reset is that of the unit that holds the RAM. The wrappers have no reset port, so
``dv/sva/pmd_ram_1r1w_bind.sv`` binds a ``pmd_unit_reset`` instance named
``u_unit_reset`` to every unit that holds a ``pmd_ram_1r1w``, connected to the unit's
``rst_n``, and the checker bound to each wrapper takes ``u_unit_reset.rst_n`` by an upward
reference. A wrapper in a unit without that instance fails the build at the reference. The
RAM bench binds its own ``u_unit_reset`` (``dv/tests/unit/pmd_ram_bench_reset.sv``),
whose ``rst_n`` the test drives, and runs the same read of the word being written out of
reset, where the checker must stop the simulation (``test_ram_1r1w_checker_fires``), and
in reset, where it must not (``test_ram_1r1w_checker_skips_reset``). A ``pmd_ram_sp`` has
one port, so its reads never meet its writes, and the checker does not judge the read data
of its write cycles.

The checker stops a simulation at its first error, so a run names one instance at most,
and a run that passes shows only that no instance met the case. To count the port use of
every ``pmd_ram_1r1w`` in reset, set ``PMD_RAM_RESET_MONITOR=1``. The tests then build
models of their own, under the build name with ``_reset_monitor`` added, which bind
``pmd_ram_reset_monitor`` to every ``pmd_ram_1r1w``. The checkers print every error and
run on (``+verilator+error+limit``), and a run with a checker error still fails. The
monitor counts every clock edge after time zero at which the unit that holds the RAM is in
reset, taken from the same ``u_unit_reset`` as the checker. In the top-level and unit
benches that reset is low while the bench's ``rst_n`` pin is low or its power-up flop is
still clear. The monitor judges nothing. Each instance prints a line for every reset edge
at which both of its enables are asserted, with the two words and the time. At the end of
the run it prints its numbers of reset edges, of those with a write, with a read, with
both, and with a read of the word written (collisions). The seed is the default one of the
build unless ``PMD_SEED`` is set, and CI does not set the variable. To run one case of a
unit bench, set ``COCOTB_TEST_FILTER``, which cocotb's runner takes from the environment
in place of the case list of the test.

For example, the handset top over 100 seeds:

.. code-block:: bash

   for seed in $(seq 1 100); do
     PMD_SEED=$seed PMD_RAM_RESET_MONITOR=1 python3 -m pytest -s \
       "dv/tests/top/test_top_hs.py::test_top_hs[lmmse_then_kbest16]" > build/reset_$seed.log
   done
   grep -h "pmd_ram_reset_monitor" build/reset_*.log

The runs below used the monitor, one case per bench, and were made while the checker still
judged every edge in reset and the QRD row stores' read enable was gated with ``rst_n``:
``lmmse_then_kbest16`` at the top level, and ``ring_fetch``, ``llr_layout``,
``zero_energy_layers``, ``every_modulation_and_layer_count`` (both LLR benches),
``mve_read_after_broadcast``, ``random_groups_with_backpressure``, ``random_jobs`` and
``singular_sigma_zero`` in the order of the table. Port use counts the runs in which any
instance wrote or read in reset. Both counts the edges with both enables of one instance
asserted, and collisions those on one word.

=============================================== ====== ========= ========= ========= ==========
Bench and builds                                Seeds  RAMs      Port use  Both      Collisions
=============================================== ====== ========= ========= ========= ==========
``test_top_hs``                                 1-143  26        142       117       0
``test_top_cpe``                                1-60   83        60        35        2
``test_dma_read``                               1-20   2         7         0         0
``test_dma_write``                              1-20   1         3         0         0
``test_kbest``, hs / cpe                        1-20   5 / 9     9 / 7     0         0
``test_list_llr``, hs / cpe                     1-20   1 / 1     0         0         0
``test_lmmse_llr``, hs / cpe                    1-20   1 / 1     0         0         0
``test_mve``, hs / cpe                          1-20   1 / 1     14 / 14   2 / 2     0
``test_pack``, hs / hs without the DMA / cpe    1-20   1 each    16 each   6 each    0
``test_ingest``, hs / hs without the DMA / cpe  1-20   2 / 2 / 4 0         0         0
``test_qrd``, hs / cpe                          1-20   16 / 64   15 / 15   2 / 1     0
=============================================== ====== ========= ========= ========= ==========

Every edge with both enables was the first clock edge after time zero (5 ns), where the
control flops still hold their power-up values, and no later reset edge had one. The two
collisions were both in the CPE top: the K-best row store of level 15 on word 2 at
``PMD_SEED=22``, and the packer's reorder buffer on word 11 at ``PMD_SEED=30``. The RAM
checker then reported both, and both runs failed. Without the monitor,
``test_top_cpe[lmmse_then_kbest16]`` failed the same way at both seeds, at 5 ns on the
same instance and word, and passed at its default seed. Both reads were in reset, so the
checker no longer judges them. The edges with both enables were in the K-best row stores,
the LLR parameter stores, the matrix-vector engine, the reorder buffer and the column
buffers of the QRD steps, never in the QRD row stores, the DMA stream, the write buffer or
the RE issue's buffers. The LLR and RE issue benches drive the enables of their stores
from bench inputs that are idle in reset, so those benches cannot show the case, but the
top-level runs can.

With the checker judging out of reset only, ``test_top_cpe[lmmse_then_kbest16]`` and
``test_top_hs[lmmse_then_kbest16]`` pass at seeds 1 to 18, 22 and 30, run one seed at a
time with ``PMD_SEED`` as in the example above but without the monitor. With the monitor
at ``PMD_SEED=22``, each of the 83 RAMs of the CPE top saw 5 reset edges. Of those RAMs,
17 wrote in reset and 2 read, and the K-best row store of level 15 again read word 2 at 5
ns while writing it, which the checker no longer judges, so the run passed. Each of the 26
RAMs of the handset top saw 5 reset edges at that seed, and 8 of them wrote in reset and
none read.

Some of these runs failed for other reasons, each of them a testbench fault. The QRD
bench failed at seeds 9, 11, 12, 19 and 20 of both builds at time zero, because its reset
loop checked ``out_valid`` at a falling edge, and a clock that starts at 1 has its first
falling edge at time zero, before any rising edge has reset the flops.
``test_dma_read[ring_fetch]`` failed at seeds 9 and 15 for the same reason, on a
``fault_valid`` sampled at that edge, with and without the monitor, and its
``abort_mid_job`` failed at seed 15 on a stream beat taken at that edge. Both benches now
wait for a rising edge in reset before they sample an output, as the packer bench does, so
the DMA read bench's cycle numbers and its read slave's are in the same relation at every
seed. The abort cases of that bench compare the two, and at seeds 9 and 15 they then failed
on a read of the aborted job whose address was already offered when the abort was taken,
which an AXI master must not withdraw. They now allow that read and no later one, and they
check that the next job's first address handshake comes after the edge that took the last
beat of the aborted job.

``test_ingest[cpe-random_jobs]`` timed out at seed 2, with and without the monitor. Its
random traffic left the channel stream with no packet of the expected job or of a job
queued behind it, so ingest dropped every later channel packet as STRAY and waited for a
channel header, as the matching rules require, while the bench waited for every beat to be
taken. The bench's model now stops at the group for which a stream runs dry. The bench then
checks every output up to that group, and the packets that ingest holds stay on the other
stream. The QRD bench now passes at those five seeds and at its default seed in both
builds, every DMA read case at seeds 1 to 20 and at its default seed, and every ingest case
at the default seeds and, in the CPE build, at seed 2.

Neither the checker nor the monitor judges an edge at time zero. A unit bench evaluates the
design once at time zero, before it starts its clock, and Verilator can take a random clock
of 1 as a rising edge there. That edge is then the first reset edge, and a bound module
cannot show whether a RAM took it, because the design and a bound module can disagree on
whether that edge happened. In these runs a unit bench whose clock started at 1 had its
first falling edge at time zero, and where it counted its reset cycles from that edge, the
monitor counted one reset edge fewer. In the matrix-vector engine bench 6 of those 11 runs
used a port in reset, against 8 of the other 9, which fits a first reset edge at time zero
in some of them. The list LLR, LMMSE LLR, matrix-vector engine, clock gate, K-best and
ingest benches now wait for a rising edge in reset before they count their reset cycles or
sample an output, as the QRD and DMA read benches do, and their rows of the table have not
been run again since.

======================= ====================================================================
Test                    Stimulus and checks
======================= ====================================================================
``test_regs``           Register map and reset values, strobes, PSLVERR, commands, faults and
                        interrupts with set and clear in one cycle, counters, statistics,
                        ring registers, an access in the first cycle after reset. Every
                        define of the register header is compared with the model's offsets,
                        fields and codes, and a define that the model does not know fails
``test_job_queue``      Random submit, status and pop against the queue model, full queue,
                        placeholders, abort before, at and after the last status beat, reset
``test_ingest``         Random jobs with resync cases (stray, surplus, missing, short and
                        long packets, wrong type), sustained group rate, context, credit and
                        RE buffer limits, reset in mid-packet, abort in mid-packet with the
                        DMA flush and a next job that reuses the ID, and without the DMA an
                        abort that ignores the flush; values against the model, which also
                        gives the group at which ingest waits when a stream runs dry
``test_qrd``            Bit-exact R, Q1H and perm for every layer count and channel type,
                        singular channels, zero layer, rank threshold, initiation interval,
                        random handshakes, every group slot held with the output stalled,
                        reset, and checker probes
``test_recip``          Every 16-bit mantissa, edge values and random inputs
``test_select``         Random groups and tables, threshold boundaries, throughput
``test_rinv``           Every broadcast field for every shape and detector, interval, reset
``test_mve``            Both detectors' shifts, limits, full rate, read after broadcast
``test_lmmse_llr``      Every modulation and layer count, non-Gray labels, full rate
``test_kbest``          Survivors of every level for K of 1, 2, 8, 9 and 16, identical
                        PEDs, zero layers, word limits, class changes, clock gating
``test_list_llr``       Random unsorted lists, every modulation and layer count
``test_pack``           Backpressure, detectors overtaking in the reorder buffer, missing
                        hypotheses with a gain below one, zero layers, MALFORMED groups,
                        read-error groups, the LLR sideband on every beat, a one-cycle
                        reset before, at and after the first, middle and last read
                        decision of a draining LMMSE group, then random groups
``test_dma_read``       CPE only. Ring fetch at sizes 1 and 256 with wrap, RING_TAIL writes
                        during a fetch, slot and enable changes, RING_CTRL.BUSY, a head clear
                        by a base or size write, a failed descriptor read and its restart,
                        group reads against memory with throttled AR and R, read errors,
                        4 KB splits, sustained rate at read latency 64 and 128,
                        abort in mid-job with the flush held until the job's input is
                        complete, reset in mid-traffic, fault merge order, channel reads
                        held until the RE buffer room covers the group and the RE beats
                        held, and issued at exactly that room, channel reads held while
                        the channel packets and ``channels_held`` reach 2 and issued in
                        the first cycle below, with RE bursts and the second burst of a
                        split channel packet going on, and an abort while a channel waits
``test_dma_write``      CPE write engine against a small AXI write slave: LLR layout and
                        padding for every modulation and layer count, large group indices,
                        4 KB splits, held responses, SLVERR on LLR bursts and status blocks,
                        aborted groups, throttled channels, the address channel held until
                        the burst queue is full, reset in mid-burst, an access in the first
                        cycle after reset, sustained rate
``test_clock_gate``     Random enables changed in either clock phase, gated edges only on
                        clock edges, an enable raised or dropped while the clock is high
``test_ram``            Random reads and writes of both wrappers against a dictionary, reads
                        of the word written in the cycle before, for flop shapes and macro
                        shapes tiled in depth and width, with the tile grid checked against
                        an independent choice of macro, and checker probes, one of them a
                        read of the word being written
======================= ====================================================================

Builds without the DMA
~~~~~~~~~~~~~~~~~~~~~~

``pmd_ingest``, ``pmd_pack``, ``pmd_regs`` and ``pmd_job_queue`` take a ``DMA`` parameter,
which is clear in the handset top. Their benches build each unit three times, and the
pytest ID names the build (for example ``test_pack[hs_nodma]``).

=================== ======================= ===================
Bench               Builds with the DMA     Build without it
=================== ======================= ===================
``test_ingest``     ``handset``, ``cpe``    ``handset_nodma``
``test_pack``       ``hs``, ``cpe``         ``hs_nodma``
``test_regs``       ``handset``, ``cpe``    ``handset_nodma``
``test_job_queue``  ``handset``, ``cpe``    ``handset_nodma``
=================== ======================= ===================

The build without the DMA runs every case of its bench that needs no DMA, with the same
model and expectations. Where the specification gives the DMA inputs no effect, the model
applies that: a read-error mark is ignored, the packer's slot and group index are zero on
every beat, and a fault of the DMA source is not captured or counted and does not set the
FAULT cause. The job queue bench sends no BUS_ERROR group status without the DMA, because
no unit of that build reports one. The cases below are not run without the DMA, because each one tests a DMA
feature that this build leaves out.

========================================= ==============================================================
Case                                      DMA feature
========================================= ==============================================================
``test_ingest`` ``read_error_marks``      Read-error mark on the input streams
``test_ingest`` ``abort_flush``           Ingest flush after an abort, with a next job that reuses the ID
``test_pack`` ``read_error_groups``       Read-error bit of a packer context and BUS_ERROR status
``test_job_queue``                        A status on its way to memory, which holds the record of a
``cut_job_waits_for_status_in_flight``    job cut by an abort
``test_job_queue``                        A last status beat that has left the core but is not yet
``abort_after_last_beat_left``            retired, which an abort must not find
========================================= ==============================================================

These cases run only without the DMA:

============================================ ======================================================
Case                                         Check
============================================ ======================================================
``test_ingest`` ``read_error_mark_ignored``  Groups whose channel packet, RE packet or both carry
                                             the read-error mark are read, scaled and issued like
                                             unmarked groups, and no group has ``bus_error``
``test_ingest`` ``abort_without_flush``      An abort inside an RE payload ends the job at once
                                             with ``done_cut`` while the flush input is held high,
                                             the rest of the packet is dropped without a fault,
                                             the job's queued channel packet is one PKT_STRAY, and
                                             the next job is exact
``test_pack`` ``read_error_mark_ignored``    Groups with ``bus_error`` leave as MALFORMED with zero
                                             LLRs, and every beat has a zero slot and group index
``test_regs`` ``dma_fault_source_ignored``   Every fault code on the DMA source alone leaves
                                             FAULT_CAPTURE, the counters, the FAULT cause and
                                             ``irq`` at zero, and beside an ingest fault with a
                                             higher code only the ingest fault is captured and
                                             counted
``test_job_queue``                           A job cut by an abort is recorded as soon as its
``cut_job_ignores_pending_input``            last context is free, with the pending input held
                                             high on every slot
============================================ ======================================================

``abort_without_flush`` uses a new job ID for the next job. A packet of the aborted job
that is still queued would be AHEAD for a job that reuses its ID, and only the CPE flush
keeps such a packet away from it. The ingest checker leaves out its flush assertions
without the DMA, because that ingest has no flush.

Top-level tests
---------------

``dv/tests/top/test_top_hs.py`` drives ``pmd_top_hs`` through its ports only. Each case
compares every LLR and status beat bit for bit with the transaction model, checks every
LLR against the clip, and checks completion records, fault capture and counters.

======================================== ==========================================================
Case                                     Purpose
======================================== ==========================================================
``register_map``                         ID, BUILD, VERSION, byte strobes, unmapped and CPE-only
                                         addresses, command strobes, abort of an unknown job, the
                                         completion interrupt, and counter and statistics clears
``random_qpsk``, ``random_16qam``,       Random jobs, layers, group sizes, detectors, labels,
``random_64qam``                         thresholds, gain and clip on Kronecker channels, with
                                         random valid and ready
``singular_channel``, ``sigma_zero``,    Corner cases of the fault table
``zero_energy_layer``,
``saturated_inputs``, ``y_overflow``
``malformed_resync``, ``stray_packet``,  Packet matching and placeholders (DR6, SR1, SR2)
``surplus_packet``,
``last_job_without_groups``,
``placeholders_then_submit``,
``duplicate_job_id``,
``queued_job_rejected``
``queued_job_aborted``,                  Abort (DR9, SR5)
``abort_running``,
``abort_started_idle``,
``abort_all_then_clean``
``fault_capture_latency``,               Every fault captured within 2,000 cycles (DR10) of the
                                         submit, the ABORT write or the cycle in which the test
                                         queues the packets. The group faults, SIGMA_ZERO to
                                         INPUT_SAT, are also timed from the handshake of the last
                                         beat of the group's input
``fault_capture_abort``
``fault_capture_y_overflow``             One received sample that overflows after the exponent
                                         shift, in the last RE of the last of eight K=16 groups of
                                         4 RBs, captured within 2,000 cycles of its beat's handshake
                                         and of the handshake of the group's last beat
``fault_capture_rank_deficient_worst``   The worst point of the rank sweep (below): a singular
                                         channel with sigma 1 in the last of 48 K=16 groups of 1 RB
                                         at 2 layers, captured within 2,000 cycles of the handshake
                                         of the last beat of the group's input
``fault_capture_rank_deficient_re_held`` A singular channel with sigma 1 in the first of four K=16
                                         groups of 4 RBs, whose RE stream is held off for 6,000
                                         cycles once the channel packet is in, captured within
                                         2,000 cycles of the RE packet's last beat
``reset_mid_traffic``                    Reset with traffic on every port, then an access and a
                                         beat in the first cycle after reset (DR8)
``reset_mid_traffic_one_cycle``          The same with ``rst_n`` low for exactly one cycle, every
                                         input active and nothing taken in it
``one_cycle_reset_kbest``,               A reset of exactly one cycle at moments over the whole
``one_cycle_reset_lmmse``                life of a job of two 1-RB groups (K-best K=8 or LMMSE, 4
                                         layers, 16-QAM), with an ID read whose access phase is
                                         the first cycle after reset, then the cleared registers
                                         and a clean job (RL1)
``submit_overflow``                      Submit with four slots taken (DR9)
``throughput_64qam``,                    Cycles per RE over a 40-group job of 12-RE groups
``throughput_qpsk``,
``throughput_kbest8``,
``throughput_kbest16``
``throughput_kbest16_then_lmmse``        Cycles per RE of a 40-group LMMSE job submitted straight
                                         after a 16-group K=16 job, against 4 (DR5)
``long_backpressure``                    Output held off while many groups are in the block (DR1)
``re_buffer_full``                       Output held off while 4-RB groups arrive, until ingest
                                         holds an RE beat with all 512 REs of the RE buffer taken
``kbest_forced``, ``kbest_k_sequence``,  K-best at every K class, falling K, modulation and
``kbest_mixed_backpressure``             layers back to back (DR2), both detectors in one job under
                                         backpressure (DR1)
``abort_status_held``                    Abort while an OK status beat of the job, not its last,
                                         is offered and held by ``llr_tready`` low
``abort_partial_input``                  Abort of a job whose input is partly read, acting inside
                                         a channel packet, inside an RE packet and between groups
``abort_context_wait``                   Abort while every context is held and a read group waits
                                         for one
``aborted_id_reused_packet_queued``      A late packet of an aborted job held at both inputs while
                                         no job is started, then a job that reuses the ID: its group
                                         0 is MALFORMED, its group 1 is read from the late packets,
                                         and its own packets are STRAY at the next job
``meet_completion_push_pop``             Completion pop, and a read of the empty FIFO, in the
                                         cycle of a push
``meet_table_write``                     Threshold and bit-label writes in the cycle a group
                                         reads them
``meet_irq_cause``                       FAULT cause set and cleared in one cycle
``meet_fault_counter``                   FAULT_COUNT written one cycle before, in and one cycle
                                         after an increment
``meet_two_faults``                      DESC_FIELD and PKT_STRAY raised in one cycle
``meet_duplicate_id``                    Descriptor with the ID of a running job, of a job whose
                                         record waits, and two cycles after a pop
``meet_abort_last_status``               Abort while the last status beat is offered, and in the
                                         cycle of its handshake
``lmmse_then_kbest16``                   One LMMSE job (64-QAM) and one K=16 job (16-QAM) of two
                                         12-RE groups each, through the ports only, so that
                                         ``make gate`` can run it on the netlist
======================================== ==========================================================

The one-cycle reset cases run their job once without a reset and take each group's span
on the LLR stream from it. They then reset the block at moments from 2 cycles after the
submit to 5 cycles after the last status beat: every 19 cycles, every 3 cycles while a
group leaves, and every cycle after the last status beat. In the reset cycle ``pready``,
both input readies, ``llr_tvalid`` and ``irq`` must be low, and the ID read set up in it
must complete in the next cycle. After each reset STATUS, IRQ_ENABLE, IRQ_STATUS,
JOB_WORD0, ABORT_STATUS, COMPLETION_LEVEL, FAULT_CAPTURE, STAT_RES and STAT_JOBS must read
zero and the bit labels must be kept, and a clean job must match the model. Only 1-RB
groups at 4 layers, 16-QAM and K=8 are swept, on one seed. ``reset_mid_traffic`` and its
one-cycle variant drive every input 1 ns after the falling edge in each reset cycle,
because the cocotbext-axi source and sink drop ``tvalid`` and ``tready`` when ``rst_n``
falls, and check that every input is active there.

CPE top-level tests
-------------------

``dv/tests/top/test_top_cpe.py`` drives ``pmd_top_cpe`` through its ports only, with
cocotbext-apb on APB and a memory on the AXI4 master (``pmd_cpe_env.py``). The memory is
built on cocotbext-axi's channel models rather than ``AxiRam``, because ``AxiRam`` serves
one burst at a time. It returns read data a fixed number of cycles after each AR
handshake, so many bursts can be in flight, throttles all five channels at random,
answers SLVERR or DECERR for beats inside error ranges and stores no write beat inside
one, and can hold write responses and read data back. It can also send a descriptor
read around a held data beat, which interleaves the two read IDs as AXI allows. After
every case each line that the model
predicts must be in memory bit for bit, every LLR must be inside its job's clip, and no
other line may have been written. A port monitor checks every cycle that requests and
write beats stay offered until taken, that ``wvalid`` stays high inside a burst, that no
burst is longer than 16 beats or crosses 4 KB, that at most 8 group read bursts, 8 write
bursts and one descriptor read are in flight, that group reads fall inside the buffers
of submitted jobs, that a status block is issued only after the write responses of every
LLR line of its group, that no LLR line of a group is issued after its status block, and
that ``rready`` and ``bready`` are high out of reset. A group of an aborted job may close
early, so its status block needs only the responses of the LLR lines issued by then.

========================================== ===============================================================
Case                                       Purpose
========================================== ===============================================================
``register_map``                           ID, BUILD, VERSION, ring register fields and reset values,
                                           unmapped addresses, completion interrupt
``random_qpsk``, ``random_16qam``,         Random jobs of 1 to 8 layers, K of 1, 8, 9 and 16, both
``random_64qam``                           detectors, 2 to 4 RBs, labels, thresholds, gain and clip on
                                           Kronecker channels, over APB (QPSK) or the ring, with read
                                           latency 4, 24 or 64 and 30 % throttling on every channel.
                                           Each case fails unless one of its jobs ends in a group whose
                                           count of 128-bit LLR words is not a multiple of 16 (CR6)
``singular_channel``,                      Corner cases of the fault table at 8x8, each followed by a
``sigma_zero``,                            clean 8-layer job
``zero_energy_layer``,
``saturated_inputs``
``y_overflow_groups``                      Received samples at full scale on groups of 8 and 1 layers,
                                           so that every group raises Y_OVERFLOW and both INPUT_SAT events
``identical_peds``                         K-best with every candidate of a level at the same PED
                                           (orthogonal channel, no received signal)
``kbest_fast_then_slow``                   A 16-group K=8 job and a K=16 job behind it, long enough that
                                           the first K=16 RE enters the tree right behind the last K=8 RE
``both_detectors_write``                   Two 6-layer jobs of 2-RB groups in automatic mode (K=8, then
                                           K=16), each with groups K-best, LMMSE, K-best, LMMSE, so that
                                           REs of both detectors reach the packer in one cycle. Fails if
                                           ``pmd_pack_checker.c_both_detectors_write`` is not hit (see
                                           Cover points)
``selector_full``                          A 48-group job of 8-layer 2-RB groups read at full rate, in
                                           which the selector holds two groups for the R inversion
``qrd_slots_full``                         11 jobs of 2-RB groups read at full rate, each aborted once
                                           the next is read, until the QRD holds 16 groups, then a
                                           job that runs whole (see Cover points)
``kbest_abort_k_change``                   Running K=16 job and the K=8 job behind it aborted while no
                                           write response returns, then a job with K=4 (DR2, DR9)
``abort_queued``                           Queued job aborted while reads are held, nothing read for it
``abort_running_reads_outstanding``        Running job aborted with group reads outstanding at read
                                           latency 128, no read for it from 4 cycles after the write
``abort_while_writing``                    Running job aborted once its first group is in memory and the
                                           second group's LLR bursts have begun
``abort_flush_channel_packet``             Running job of 4-RB groups aborted inside channel packet 0 while
                                           the read data of its begun packets is held. Its record is
                                           popped, a job with the same ID is submitted and the data is
                                           then released. The case repeats with another ID
``abort_flush_re_packet``                  The same, aborted inside RE packet 0
``abort_flush_between_groups``             The same, aborted once group 0 is read whole
``abort_drained_read_error``               Error response on a read in flight at an abort, captured as
                                           BUS_ERROR of the group read, which no group carries
``abort_held_re_buffer_full``              Every write response held until the RE buffer has no room
                                           for another group, then the job of 40 one-layer QPSK groups
                                           is aborted between groups, with the next group's channel not
                                           read. A job with the same ID follows
``abort_held_unissued_reads``              The same with 4-RB groups, whose RE packets are larger than
                                           the DMA's RE stream buffer
``abort_held_context_wait``                The same with a read error on every group, so that all 32
                                           contexts are held and a read group waits for one at the abort
``completion_after_last_response``         No record or interrupt while the last status block's response
                                           is held, an abort then is not found, and a late error
                                           response on the last LLR burst gives BUS_ERROR (DR7)
``read_errors``                            Error responses on a channel buffer and an RE buffer
``write_errors``                           Error responses on an LLR burst and on a status block
``descriptor_read_error``                  Ring halt, RING_FETCH, RING_HALT cause, the same entry read
                                           again after HALTED is cleared (DR7)
``fault_capture_latency``                  BUS_ERROR on a read and a write, and RING_FETCH, each
                                           captured within 2,000 cycles of the error response (DR10)
``fault_capture_y_overflow``               One received sample that overflows after the exponent shift,
                                           in the last RE of the last of six K=16 groups of 4 RBs,
                                           captured within 2,000 cycles of the R handshake of its beat
                                           and of that of the last beat of the group's reads
``fault_capture_rank_deficient``           A singular channel with sigma 1 in the last of sixteen K=16
                                           groups of 4 RBs, whose read the DMA holds for RE buffer room
                                           (more than 16 cycles after the burst before it).
                                           RANK_DEFICIENT must be captured within 2,000 cycles of the R
                                           handshake of the last beat of the group's reads, and also of
                                           the channel's last beat (DR10)
``fault_capture_rank_deficient_2rb``       The same two bounds with the singular channel in the last of
                                           thirty-two K=8 groups of 2 RBs, the CPE minimum, where ingest
                                           reads a group faster than the QRD takes one, so the
                                           channel count holds the reads
``fault_capture_rank_deficient_worst``     The worst point of the rank sweep (below): the last of four
                                           K=16 groups of 2 RBs at 2 layers, read latency 0
``fault_capture_rank_deficient_slow_read`` The last of thirty-two K=16 groups of 4 RBs at 8 layers,
                                           read latency 384, with 30 % of the AR and R cycles stalled,
                                           where the rest of the RE packet is read a round trip after
                                           the channel
``fault_capture_rank_deficient_re_held``   A singular channel in the first of four K=16 groups of 4 RBs
                                           at 8 layers, whose RE data the memory holds back for 6,000
                                           cycles after the channel's last beat, captured within 2,000
                                           cycles of the last RE beat's R handshake
``re_room_threshold_in_flight``            Every write response held, so that the RE issue stops inside
                                           a job of nine 4-layer 4-RB groups, then a job of 3-RB groups
                                           sized so that its last channel waits with the RE buffer one
                                           RE short of that group's packet. The read must be held by RE
                                           room alone while the room meets the compare without spare REs
                                           and RE beats are on their way into the RE buffer (HR1)
``write_bursts_full``                      Every write response held while 8-layer 64-QAM groups leave:
                                           8 write bursts in flight for 400 cycles, counted at the ports
                                           and by the AXI checker, and no ninth address offered
``fault_merge_both_sides``                 A data read error and a write error answered so that they
                                           reach the DMA fault merge in one cycle, and a failing
                                           descriptor read and a second write error in the next, so that
                                           both of its fault queues hold a fault
``ring_wrap_size_1``,                      Ring wrap at both sizes, with placeholders filling the 256
``ring_wrap_size_256``                     entries
``ring_tail_during_fetch``                 RING_TAIL written while a descriptor read is in flight
``ring_tail_upper_bits``                   RING_TAIL written with bits set above the count modulo twice
                                           RING_SIZE, equal to RING_HEAD and then two entries ahead
``ring_busy``                              RING_CTRL.BUSY set during a descriptor read and while a
                                           fetched descriptor waits for a slot, and clear otherwise
``ring_move``                              RING_HEAD cleared by a write of each base and size register,
                                           and the ring moved with a descriptor read in flight
``ring_malformed_descriptor``              Misaligned and duplicate-ID descriptors in the ring
``submit_meets_ring``                      An APB submit takes the slot that a ring fetch was started
                                           for, and the ring descriptor enters after a pop
``ring_duplicate_popped``                  A ring descriptor with the ID of the oldest held job waits for
                                           a slot, and that job's record is popped 3 and 1 cycles before
                                           the descriptor is offered, in the cycle it is offered and 1, 2
                                           and 24 cycles after. It enters after the pop and runs as a
                                           clean job (CR8)
``halted_clear_meets_fetch_error``         HALTED cleared at 15 cycles around a failing descriptor read,
                                           the outcome must change once, from halted to read again
``reset_mid_traffic``                      Reset with read and write bursts outstanding, ``rready`` and
                                           ``bready`` low in reset, an APB access in the first cycle after
                                           it, late responses ignored, and at least one of them taken after
                                           the reset (DR8, CR3)
``one_cycle_reset_kbest``                  A K=8 job of two 2-RB groups at 8 layers through the ring,
                                           reset for exactly one cycle at 31 moments from the submit to
                                           the last status block response, with an ID read whose access
                                           phase is the first cycle after reset, then a clean job (RL1)
``one_cycle_reset_lmmse``                  The same with an LMMSE job over APB, 27 moments
``throughput_lmmse``,                      Cycles per RE between the first and last status block
``throughput_kbest8``,                     responses of a 16-group job of 2-RB groups at 8 layers and
``throughput_kbest16``                     64-QAM with read latency 64, against 8 (16 for K=16)
``throughput_lmmse_slow_read``,            The LMMSE and K=8 jobs at read latency 128, the largest for
``throughput_kbest8_slow_read``            which the interface specification (Group input) gives the
                                           rate, against 8. At the AR handshake of every group's first
                                           channel burst, fewer than two channels read before it may be
                                           still to be taken by the QRD. The K=8 case is a known issue
                                           at 8.003. Every rate case logs where its buffers lie
``channel_read_re_room_rule``              Sixteen K=16 groups of 4 RBs at 8 layers, so that channel
                                           reads wait for RE buffer room. At every channel burst that
                                           the DMA issues, ``re_room`` must cover the group's REs, the
                                           REs of the beats reserved in the RE stream buffer and left
                                           in its output register, and 3 REs more
``lmmse_then_kbest16``                     One LMMSE job (64-QAM) over APB and one K=16 job (16-QAM)
                                           through the ring, two 2-RB groups each at 8 layers, with the
                                           completion interrupt and RING_HEAD checked, through the ports
                                           only, so that ``make gate`` can run it on the netlist
========================================== ===============================================================

``PMD_SOAK`` lengthens the random and throughput cases. An aborted running job is
checked against the Abort rules from what it wrote, because which of its groups were read
and which left whole depends on timing: groups whose status block response came before
the ABORT write must be whole, then at most one group closed with a prefix of its LLR lines,
then lone ABORTED status blocks, and nothing for groups that were never read. No PKT_STRAY
may be counted after an abort in the CPE.

In the ``abort_flush`` cases the memory holds back read data from a chosen line onwards.
Every case checks that no read of the aborted job is issued after the abort and that the
next job reads nothing until every read of the aborted job has been answered. The CPE
ports do not show how far ingest has read a job, so these cases read the two stream
handshakes from the bound ingest checker to check where the abort acted. If the record of
the aborted job is not pushed within 4,000 cycles while the data is held, the case notes a
violation, releases the data and runs to the end. On the default seed ingest has taken the
header of every packet that the DMA had begun by the time the abort acts, so these cases
also pass on a design that drops such packets at ingest without the flush.

In the ``abort_held`` cases the memory holds every write response, so the LLR output stops
and ingest soon stops taking input. The case waits until neither stream has moved for 400
cycles and aborts there. Because the DMA reads a channel only once the RE buffer can take
its group's REs, and not while two channels are on their way to the QRD, a held job stops
between groups. From the same checker handshakes all three cases check that every packet
of the job that ingest has begun is taken whole by the ABORT write, and from the read
requests that the next group's channel has not been read. The context case also checks
that all 32 contexts are held. Every packet of the job begun by then must be sent whole,
and none may begin after it. A header that is offered and not taken at the abort is not
reached, and since the channel count no CPE case stops ingest inside a packet at a context
wait either, because the group that waits for a context has been read whole and holds the
count. The README (Known issues) gives a reading of these stalls.

The one-cycle reset cases also run their job whole first. They place 16 moments evenly
from the submit to the last status block response, and 4 more on each of these, as seen in
that run: group or descriptor reads in flight, write bursts in flight, a K-best group
waiting for its parameters with the clock gate open, and a reorder buffer read of the
packer or its decision, the last two read from the bound checkers. In the reset cycle
``pready``, ``irq``, ``arvalid``, ``awvalid``, ``wvalid``, ``rready`` and ``bready`` must
be low, and the ID read must complete in the next cycle with ``rready`` and ``bready``
high. The memory then answers what was in flight, the registers that reset clears must
read zero, the interrupt enable (and in the K-best case the ring) is loaded again, and a
clean job of the same shape must match the model. A case fails if any of its hazards is
met fewer than three times. On the default seed the K-best case meets reads 4 times, the
gate 4, the drain 7 and writes 7, and the LMMSE case reads 4, the drain 7 and writes 7.
Note that the memory answers requests made before the reset after it, which the interface
specification rules out, and each clean job waits until those answers are in.

In every CPE case the bound ``pmd_re_room_checker`` fails the run if ingest holds an RE
payload beat back on a full RE buffer (``a_re_payload_room``), which the DMA's hold of
channel reads must prevent. Only the top-level builds bind it, because the ingest unit
bench sends packets without that hold, and it judges nothing in the handset.

``re_room_threshold_in_flight`` takes that hold to its threshold. It reads the DMA's read
state, ``re_room`` and the RE stream's reserved beats through the hierarchy, and counts
as in flight the stream beats that neither count holds (the rest of the stream's output
register, ingest's input buffer and the lanes of a part-written RE). In a run of the case
alone on the default seed, as ``make test`` runs it, the first job stops the RE issue
after 243 REs and leaves 323 REs free, so the second job has nine 3-RB groups. The last
channel is then held for 121 cycles in which the room meets the compare without spare REs
by up to 1 buffer beat, with up to 6 stream beats in flight and no RE read out, first at
66 free REs and 5 free stream buffer beats. Once every RE is in, 35 REs are free for a
36-RE packet, so a hold without spare REs would leave ingest waiting. The case fails if
the first job leaves a free count other than a multiple of 36 less one, which depends on
how many REs the output path takes before it stops.

``channel_read_re_room_rule`` checks the same hold against a rule at least as strict as
that of the interface specification, which also counts the beat in the stream's output
register, rather than against the DMA's own compare. On the default seed its channel
bursts from the eleventh group on are issued with exactly the room that the rule asks for,
51 free REs, but with nothing reserved in the RE stream and its output register empty, so
the case does not reach a read at the threshold with beats still on their way.

Every CPE capture case of SIGMA_ZERO, RANK_DEFICIENT, ZERO_LAYER and INPUT_SAT is timed
from the last beat of the group's input (interface specification, Faults).
``fault_capture_y_overflow`` is also timed from the R handshake of the beat that holds the
sample, an earlier start. ``fault_capture_rank_deficient`` and
``fault_capture_rank_deficient_2rb`` are also timed from the channel's last beat, where a
channel held behind REs or queued ahead of the QRD shows first. These cases assert the
bound from both starts. The other rank cases log the figure from the channel's last beat
and assert no bound on it.

The CPE figures below were measured by ``make test`` (``test_top_cpe``) on the default seed.
The throughput jobs have 16 groups of 2 RBs at 8 layers and 64-QAM, and read latency 64.

==================================================== ====================================== ======== ========
Quantity                                             Case                                   Target   Measured
==================================================== ====================================== ======== ========
Cycles per RE, LMMSE                                 ``throughput_lmmse``                   8        8.000
Cycles per RE, K-best K=8                            ``throughput_kbest8``                  8        7.994
Cycles per RE, K-best K=16                           ``throughput_kbest16``                 16       15.983
Cycles per RE, LMMSE, read latency 128               ``throughput_lmmse_slow_read``         8        8.000
Cycles per RE, K-best K=8, read latency 128          ``throughput_kbest8_slow_read``        8        8.003
Cycles from a read error response to its capture     ``fault_capture_latency``              2,000    4
Cycles from a write error response to its capture    ``fault_capture_latency``              2,000    3
Cycles from a descriptor read error to RING_FETCH    ``fault_capture_latency``              2,000    8
==================================================== ====================================== ======== ========

The CPE capture cases of INPUT_SAT and RANK_DEFICIENT give these figures. A figure with
no target is logged by its case and not asserted.

============== ========================================== ===================== ====== ========
Code           Case                                       Cycles from           Target Measured
============== ========================================== ===================== ====== ========
INPUT_SAT      ``fault_capture_y_overflow``               Sample's R beat       2,000  121
INPUT_SAT      ``fault_capture_y_overflow``               Group's last R beat   2,000  120
RANK_DEFICIENT ``fault_capture_rank_deficient``           Group's last R beat   2,000  1,657
RANK_DEFICIENT ``fault_capture_rank_deficient``           Channel's last R beat 2,000  1,753
RANK_DEFICIENT ``fault_capture_rank_deficient_2rb``       Group's last R beat   2,000  1,755
RANK_DEFICIENT ``fault_capture_rank_deficient_2rb``       Channel's last R beat 2,000  1,803
RANK_DEFICIENT ``fault_capture_rank_deficient_worst``     Group's last R beat   2,000  1,775
RANK_DEFICIENT ``fault_capture_rank_deficient_worst``     Channel's last R beat none   1,823
RANK_DEFICIENT ``fault_capture_rank_deficient_slow_read`` Group's last R beat   2,000  1,570
RANK_DEFICIENT ``fault_capture_rank_deficient_slow_read`` Channel's last R beat none   2,067
RANK_DEFICIENT ``fault_capture_rank_deficient_re_held``   Group's last R beat   2,000  1,657
RANK_DEFICIENT ``fault_capture_rank_deficient_re_held``   Channel's last R beat none   7,754
============== ========================================== ===================== ====== ========

The whole CPE file, build included, took 1,467 seconds on one worker of a shared machine,
in a run in which the ``abort_flush`` cases waited 20,000 cycles for the record instead of
the 4,000 they wait now.

Capture sweep of a singular channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make rank-sweep RANK_BUILD=cpe`` (or ``hs``) runs the cocotb test ``rank_sweep`` of the
top's test file through ``dv/tests/top/rank_sweep.py``, outside ``make test``. Each point
is one K-best job, started from a reset, with sigma 1 and one singular channel, and the
test prints one line per point as it runs. The line gives the RANK_DEFICIENT capture
latency from the last beat of the group's input (``latency``) and from the channel's last
beat (``channel``), both taken at the handshakes that the interface specification
(Faults) names. The split columns are:

=========== ================================================================================
Column      Cycles
=========== ================================================================================
``gap``     From the group read burst before the channel's first burst to that burst (CPE)
``read``    From the channel's first read burst to its last beat (CPE)
``ingest``  From the channel's last beat to ingest's handshake of it (CPE)
``re``      From the channel's last beat to ingest's handshake of the RE packet's last beat
            (CPE), or to the RE packet's last beat at the port (handset, negative when the
            channel packet ends later)
``input``   From the channel's last beat to the last beat of the group's input (CPE)
``qrd``     From the last beat of the group's input to the QRD input handshake
``rank``    From the QRD input handshake to the QRD's fault
``capture`` From the QRD's fault to the FAULT interrupt
=========== ================================================================================

The QRD and ingest handshakes are read from the bound QRD and ingest checkers. In the CPE
the point's read latency is printed in the first column named ``latency``. Every point
compares its LLRs, status, records and registers with the model. A point fails when it runs
past its own cycle watchdog, fails a check or measures more than 2,000 cycles from the last
beat of the group's input, and the test fails if any point fails. It also logs the worst
point from each start. The stimulus is drawn again, up to 8 times, while the model finds
any fault other than RANK_DEFICIENT of the singular group.

``RANK_POINTS`` holds crosses of field lists, separated by semicolons, for example
``"rbs=2 k=1-16 position=middle,3 latency=0"``. A field left out takes its list from
``RANK_SWEEP_FIELDS`` in the test file, and an empty ``RANK_POINTS`` runs those lists
alone: 2, 3 and 4 RBs, read latency 8, 64 and 128, the three modulations, the first,
middle and last group, K of 1, 8, 9 and 16, 32 groups and 8 layers in the CPE (324
points), and 1 to 4 RBs, the three modulations, the same groups and K, 48 groups and 4
layers in the handset (144 points). The ``throttle`` field, 0 in those lists, stalls a
percentage of cycles at random, each channel with its own pattern as in the random tests.
In the CPE it stalls the memory's AR and R channels, and in the handset both input streams.
The memory's write side answers with no random stalls and a write latency of 4, and the
LLR stream of the handset is always ready, because the interface specification (Faults)
does not bound capture while the LLR stream is held off.

These runs without stalls were made on the default seed, and every point passed:

.. code-block:: text

    make rank-sweep RANK_BUILD=cpe RANK_POINTS="modulation=2 latency=8,64"
    make rank-sweep RANK_BUILD=cpe RANK_POINTS="modulation=2 latency=128"
    make rank-sweep RANK_BUILD=cpe RANK_POINTS="modulation=0,1 latency=8"
    make rank-sweep RANK_BUILD=cpe RANK_POINTS="modulation=0,1 latency=64"
    make rank-sweep RANK_BUILD=cpe RANK_POINTS="
      rbs=2 latency=0 layers=2 modulation=2 position=middle,last k=1-16;
      rbs=2 latency=0 layers=2 modulation=2 k=8 position=1-30;
      rbs=2 k=8 modulation=2 position=middle latency=0,1,2,4,8,16,32,64,128 layers=2,4,8;
      rbs=2 k=8 latency=0 layers=2 modulation=0,1 position=middle;
      rbs=3,4 k=8,16 modulation=2 latency=0,128 layers=2 position=first,middle,last;
      rbs=2 k=8,16 modulation=2 latency=0 layers=2 groups=96 position=last;
      rbs=4 k=16 modulation=2 latency=128 groups=64 position=last"
    make rank-sweep RANK_BUILD=cpe RANK_POINTS="
      rbs=4 layers=5 k=8,16 latency=0 modulation=2 groups=5 position=2;
      rbs=4 layers=4 k=8 latency=128 modulation=2 groups=5 position=2 throttle=30"
    make rank-sweep RANK_BUILD=hs
    make rank-sweep RANK_BUILD=hs RANK_POINTS="
      rbs=4 k=1-16 modulation=2 layers=2 groups=24 position=last;
      rbs=1-4 k=8,16 modulation=2 layers=2,3 position=first,middle,last;
      rbs=1,4 k=16 modulation=2 layers=2 position=1,2,4,8,12,16,20,32,40,44;
      rbs=1,4 k=16 modulation=2 layers=2 groups=96 position=middle,last"

The crosses are shown one to a line, and ``RANK_POINTS`` takes them on one line. The first
four commands are the CPE's first run, its default lists without QPSK and 16-QAM at read
latency 128, so 252 of their 324 points were run. The third CPE run holds three points
chosen for a long time from the channel's last beat, the last of them with 30 % stalls.

======= ======== ====== ============== ============== ==================================================
Build   Run      Points Worst, group's Worst,         Worst points (group's last beat)
                        last beat      channel
======= ======== ====== ============== ============== ==================================================
CPE     First    252    1,755          1,803          2 RBs, read latency 8, the middle group at every
                                                      K and the last group at K up to 8
CPE     Second   118    1,775          1,823          2 RBs, 2 layers, read latency 0, every K, from the
                                                      fourth group on (the last of 32 at K up to 8 only)
CPE     Third    3      1,669          1,857          4 RBs, 5 layers, K 8 and 16, read latency 0, the
                                                      third of five groups
Handset First    144    630            843            1 RB, K 9 to 16, the last group
Handset Second   88     630            847            1 RB, K=16, from the 45th group on
======= ======== ====== ============== ============== ==================================================

The modulation and K within its rate class changed no figure. From the last beat of the
group's input the CPE's worst is at the lowest read latency and layer count, where the
channel count holds the reads longest, and the handset's worst is with 1-RB groups at K
above 8. From the channel's last beat the worst points are those where the RE packet
arrives long after the channel, 4-RB groups in both tops.

These runs stalled the read channels or the input streams, and the last two CPE runs
also took the read latency past 128 cycles:

.. code-block:: text

    make rank-sweep RANK_BUILD=cpe RANK_POINTS="
      rbs=2 layers=2,4,8 k=8,16 latency=0,8,64,128 position=middle,last modulation=2 throttle=30;
      rbs=3,4 layers=2,4,8 k=8,16 latency=128 position=middle,last modulation=2 throttle=30"
    make rank-sweep RANK_BUILD=hs RANK_POINTS="
      rbs=1-4 layers=2-4 k=8,16 position=first,middle,last modulation=2 throttle=30"
    make rank-sweep RANK_BUILD=cpe RANK_POINTS="
      rbs=3,4 layers=8 k=16 latency=128 position=middle,last modulation=2 throttle=50,70;
      rbs=2 layers=2 k=8 latency=0 position=middle,last modulation=2 throttle=50,70"
    make rank-sweep RANK_BUILD=hs RANK_POINTS="
      rbs=1,4 layers=2 k=8,16 position=first,middle,last modulation=2 throttle=50,70"
    make rank-sweep RANK_BUILD=cpe RANK_POINTS="
      rbs=2,4 layers=8 k=16 latency=192,256,384 position=last modulation=2 throttle=0,30"
    make rank-sweep RANK_BUILD=cpe RANK_POINTS="
      rbs=3,4 layers=8 k=16 latency=288,320,352,512 position=last modulation=2 throttle=0;
      rbs=2 layers=2 k=8 latency=512 position=last modulation=2 throttle=0,30"

The split gives ``qrd``, ``rank`` and ``capture`` at the worst point from the group's last
beat, every point of these runs passed, and the last column gives the worst from the
channel's last beat.

======= ========== ====== ======== ============== =============================== ==========
Build   Stalls     Points Worst    Split          Worst point                     Channel
======= ========== ====== ======== ============== =============================== ==========
CPE     30 %       72     1,760    217, 1,542, 1  2 RBs, 2 layers, read latency   1,822
                                                  0, K=8, the last group
Handset 30 %       72     624      162, 461, 1    1 RB, 3 layers, K=16, the last  847
                                                  group
CPE     50, 70 %   12     1,738    195, 1,542, 1  2 RBs, 2 layers, read latency   1,856
                                                  0, the last group, 50 %
Handset 50, 70 %   24     478      16, 461, 1     4 RBs, 2 layers, K=16, the      847
                                                  middle group, 50 %
CPE     0, 30 %    12     1,609    66, 1,542, 1   2 RBs, read latency 192 to      2,068
                                                  384, no stalls
CPE     0, 30 %    10     1,587    44, 1,542, 1   2 RBs, 2 layers, K=8, read      2,175
                                                  latency 512, no stalls
======= ========== ====== ======== ============== =============================== ==========

Every point passed, up to read latency 512. With stalls the worst figures are those of the
runs without stalls or lower. Above read latency 128 the time from the channel's last beat
to the last beat of the group's input grows with the read latency at 3 and 4 RBs, by about
one cycle per cycle of latency (276, 340 and 470 cycles at 192, 256 and 384 with 4 RBs).
The RE packet of such a group is larger than the RE stream buffer, so the rest of it is
read a round trip after the channel. The figure from the channel's last beat passes 2,000
cycles at 4 RBs from read latency 352 (2,013 cycles, 1,981 at 320) and at 3 RBs at 512
(2,133), but from the group's last beat these points measure 1,566 to 1,579 cycles.
``test_top_cpe[fault_capture_rank_deficient_slow_read]`` keeps the point at read latency
384 with 30 % stalls (1,570 cycles from the group's last beat, 2,067 from the channel's).

A long hold-off of the RE input is run by ``fault_capture_rank_deficient_re_held`` of both
tops rather than by the sweep, which stalls only at random. The handset holds its RE stream
off for 6,000 cycles inside the singular group's RE packet once the channel packet is in,
and the CPE memory holds back the group's RE data for 6,000 cycles after the channel's last
beat. Both capture RANK_DEFICIENT within 2,000 cycles of the group's last beat (473 and
1,657 cycles), and 6,561 and 7,754 cycles after the channel's.

These were not run: the full cross of every field, the CPE's default points with QPSK and
16-QAM at read latency 128, K other than 1, 8, 9 and 16 away from the worst points, stalls
on the memory's write side or another write latency, and LLR backpressure, under which the
bound of the interface specification does not hold. Without stalls, the CPE runs took 18,
10, 18 and 19 minutes for the four parts of the first run, 22 for the second and 3 for the
third, and the handset runs 18 and 11. The runs with stalls or long read latencies took 18,
6, 9 and 6 minutes in the CPE and 8 and 4 in the handset. Each time includes the model
build, with one or two other simulations beside it.

Abort outcomes
~~~~~~~~~~~~~~

Which groups of an aborted running job are still in the block depends on timing, so the
abort cases judge the LLR stream against the rules of the Abort section rather than one
prediction. The abort acts in the second cycle after the ABORT write completes. A group
whose status beat was first offered before then must leave whole and bit-exact. Every later
frame of the job must be ABORTED, with zero flags, exponent and counts, and only the first
of them may carry data beats, which must be a prefix of the predicted ones and first offered
before the abort acted. The number of frames lies between the whole groups and the groups
whose packets were taken whole by then. The meet checker (``dv/sva/pmd_meet_checker.sv``)
records each context allocation, so the test also checks that every group given a context
sends exactly one status beat, and that after the abort acted at most the group in hand,
read whole by then, gets one. Packets of the job taken after the abort acted are counted as
PKT_STRAY, and a packet whose header was among the last two beats taken before then may be
counted or not, because the input buffer holds two beats. The next job must be bit-exact.

Requests that meet
~~~~~~~~~~~~~~~~~~

Every row of the table in the interface specification that can occur has a directed case.
The handset rows are the ``meet_*`` cases, ``submit_overflow`` and
``aborted_id_reused_packet_queued`` of ``test_top_hs``. The CPE rows are the ring cases,
``submit_meets_ring``, the ``abort_flush`` cases and ``completion_after_last_response`` of
``test_top_cpe``, except an ABORT beside a ring descriptor, which is
``ring_submit_meets_apb`` of ``test_regs``. A handset meet case first measures, on a lone
job, how many cycles after a port event the other request arrives (a completion push, a
table read, a fault), then places its own APB access on the colliding cycle with a
cycle-exact APB driver (``ApbCycles`` in ``pmd_env.py``) and holds or releases
``llr_tready`` on chosen cycles. ``pmd_meet_checker`` is bound to the core and uses only
interface signals and the APB ports. Its cover points mark each collision, and the test
fails unless the checker saw the collision in exactly the aimed cycle. Collisions that the
ports show, such as an abort in the cycle of the last status beat handshake, are checked
on the ports. Expected values are the model's, and a table race accepts exactly the LLRs
of the old table or those of the new one.

Proofs
------

``make formal`` runs every proof in ``dv/formal`` with SymbiYosys (smtbmc and bitwuzla)
and fails on any result other than PASS. Each proof is k-induction, so a PASS holds for
every reachable state and not only to a depth. Each proof also has a cover task that must
reach its cover points. A cover task writes the VCD file of each trace by replaying the
trace's witness file in Yosys (``vcd_sim``), because smtbmc took longer to read a long
trace back from the solver than to find it. The properties are the assertions of the bound
checkers in ``dv/sva``, which run unchanged in every simulation, plus lemmas in the proof
harness that tie each checker's bookkeeping to the unit's state so that the induction
closes. The harness drives the unit's inputs freely under the rules of its neighbours and
of AXI, as given in the header of each ``.sby`` file.

Every proof starts in reset and lets ``rst_n`` fall again in any later cycle, so a reset
in mid-traffic is proved and not only simulated. The checkers and the harness's own
bookkeeping restart with the unit, and an obligation of the environment ends with the
reset, as the interface specification's Reset section gives: the slave answers only bursts
requested since the last reset, and an LLR beat held before a reset need not be offered
after it. Each cover task reaches a reset with traffic in flight followed by new traffic
(``c_read_after_reset``, ``c_packet_after_reset``, ``c_write_after_reset``,
``c_record_after_reset`` and ``c_context_after_reset``).

======================== ========================== ===== ============================================
Proof                    Unit and sizes             Depth Properties
======================== ========================== ===== ============================================
``pmd_job_queue.sby``    ``pmd_job_queue``, handset 2     Every accepted submit yields exactly one
                         without the DMA and CPE          completion record, in submit order, with its
                                                          code and bad-group count. The oldest job's
                                                          record is pushed in the cycle after it
                                                          becomes eligible
``pmd_normalize.sby``    ``pmd_normalize`` (the     2     A context is allocated only while it is
                         context allocator of             free, in order, and at most 32 are held. Its
                         ingest), handset, 32             count of held contexts matches the contexts
                         contexts                         broadcast and not yet freed, also when a
                                                          malformed group takes one
``pmd_pack.sby``         ``pmd_pack``, handset, 32  2     The packer frees only a context that it
                         contexts                         holds, the oldest one, after that group's
                                                          status beat has left, also for an ABORTED or
                                                          malformed group. The contexts from the next
                                                          to be freed up to the group being drained
                                                          are held
``pmd_pack_order.sby``   ``pmd_pack_drain``,        2     Every reorder-buffer read is the next RE of
                         handset, 32 contexts,            the group at the drain, in RE order, at the
                         64-entry reorder buffer,         seq that the issue gave it. A group closes
                         groups of 1 to 48 REs            after exactly its RE count of reads, none
                                                          for a malformed group and exactly the REs
                                                          issued to it when it is cut by an abort.
                                                          Unless cut, every RE was appended and the
                                                          group's bytes fill exactly its data beats.
                                                          Every data beat of a group leaves before
                                                          its status beat, and none is lost unless
                                                          the status is ABORTED
``pmd_dma_write.sby``    ``pmd_dma_write``, four    2     Every group opened retires exactly once, in
                         entries, 64-word buffer          group order, never before its status block's
                                                          write response and within one cycle once
                                                          that response and the core's status pulse
                                                          are in. Its code is BUS_ERROR after any
                                                          error response unless it is ABORTED.
                                                          ``pending`` of a slot is set from the
                                                          group's status pulse through its retire
                                                          pulse. A status block is sent once, after
                                                          every LLR burst of its group has its
                                                          response, and every response matches a
                                                          burst. The AXI write rules below, in a task
                                                          of their own (``axi``)
``pmd_dma_read.sby``     ``pmd_dma_read`` with both 4     Every address request is the oldest reserved
                         streams                          burst with its length, every beat is written
                                                          to the stream that reserved its burst, at
                                                          most 8 bursts are reserved or in flight, a
                                                          burst is reserved only within the buffer's
                                                          room and never during an abort drain, and a
                                                          packet is queued only with room. The drain
                                                          ends only once both streams are empty and
                                                          every read was answered, and then in the
                                                          next cycle. The channel stream's count of
                                                          packets queued or sent matches the
                                                          checker's own, and a channel packet starts
                                                          only while that count plus
                                                          ``channels_held`` (free) is below 2. The
                                                          AXI read address rules below
``pmd_dma_stream.sby``   ``pmd_dma_stream``, RE (64 8     Every packet offered to ingest has a header
                         beats, packets up to 96)         of its stream's type, exactly the header's
                         and channel (32 beats,           count of payload beats and ``tlast`` on the
                         packets up to 16)                last one, also when an abort cuts it short.
                                                          An offered beat is held until taken. The
                                                          buffer is never over-committed and no beat
                                                          arrives without space reserved for it. A cut
                                                          stream with every read answered drains
                                                          within its bound
``pmd_dma_ring.sby``     ``pmd_dma_ring``, every    2     A descriptor read is one 4-beat burst at the
                         RING_SIZE                        entry of RING_HEAD, requested in exactly the
                                                          cycles that follow one in which the fetch
                                                          condition holds, held with its address until
                                                          ready, and never while a beat of the last
                                                          read is owed. Every owed beat is taken and
                                                          any other beat is dropped. In the cycle
                                                          after the beat with RLAST the descriptor
                                                          waits with exactly the beats read, or after
                                                          an error response the ring halts and raises
                                                          RING_FETCH. A descriptor is offered once per
                                                          read and held until it enters. RING_HEAD and
                                                          RING_CTRL.BUSY move as specified. The AXI
                                                          read address rules below
``pmd_dma_arbiter.sby``  ``pmd_dma_arbiter``        3     Nothing is requested or taken in reset, and
                                                          ``rready`` is high out of it. A request on
                                                          the bus is held with its whole payload until
                                                          ready and has the fixed attributes, ID 1 for
                                                          a descriptor read and 0 for a group read, at
                                                          most 16 beats, a start on a beat and no 4 KB
                                                          crossing. Every address taken is exactly one
                                                          unit's request, with its address and length.
                                                          A request is on the bus whenever one waits,
                                                          each unit waits behind at most one request
                                                          of the other, and at most one descriptor
                                                          read is in flight. Every read beat reaches
                                                          the unit of its ID in the next cycle, once,
                                                          with its data, error and RLAST
======================== ========================== ===== ============================================

The AXI rules of the DMA master are proved on the four units that drive the two channels:
the read engine and the ring, which make the read requests, the arbiter, which puts them
on the read channel and routes the data, and the write engine. ``pmd_dma_ar_checker`` is
bound to both ``pmd_dma_read`` and ``pmd_dma_ring`` and checks that a read request is held
with a stable address and length until ready, has at most 16 beats, starts on a beat and
does not cross a 4 KB boundary. The read engine's limit of 8 bursts in flight is
``a_requested_limit`` of ``pmd_dma_read_burst_checker``. ``pmd_dma_aw_checker``
on ``pmd_dma_write`` checks that the engine offers nothing in reset and keeps ``bready``
high out of it, that ``awvalid`` and ``wvalid`` are held with a stable payload until
ready, the burst shape (ID 0, INCR, 16-byte beats, at most 16 beats, on a beat, all byte
strobes), the 4 KB rule, write data only for a burst whose address was taken, ``wlast``
on exactly the last beat of each burst, and at most 8 bursts between address and
response. The write proof proves these rules in its ``axi`` task with their own lemmas,
and leaves its ``prove`` task, which proves the group and burst properties, as it was.
The write cover task leaves out eight write bursts in flight, which lies deeper than its
30 steps and is reached by ``test_top_cpe[write_bursts_full]``.

``pmd_dma_write_fifo_checker`` is bound to every ``pmd_dma_write_fifo``, the six small
FIFOs of the burst issue and the tracker. It keeps its own copy of the words held, as a
shift queue, and asserts that nothing is pushed while the FIFO is full or popped while it
is empty, that the count and the head word match its copy, that the write index leads the
read index by the count, and that the FIFO is empty in the first cycle out of reset. Note
that Verilator simulates two states, so the reset check compares the count and indices
instead of looking for X. The write proof does not include this checker, and the FIFO
rules rest on simulation.

The ring and the arbiter are proved apart and meet at the arbiter's request and data
interfaces, as the context proofs meet at the packer's ports. The arbiter proof takes as
assumptions what the other two proofs assert: each requester holds a request with its
address and length until ready and asks only for legal bursts (``pmd_dma_ar_checker``),
the ring asks again only after the last beat of its read has reached it (``a_one_read``
of ``pmd_dma_ring_checker``), and the read engine keeps at most 8 bursts in flight. The
ring proof takes as an assumption that the beats of its read reach it with RLAST on the
last, which follows from the slave's rules and the arbiter's ``a_route`` and
``a_route_payload``. Every one of these rules is about a registered output, so the
assumption in a cycle never constrains what the other side asserts in that cycle, and
the split is sound. The ring counts the beats of its read and the arbiter proof follows
RLAST instead, and the two agree because the slave puts RLAST on the last beat, as AXI
requires. The checkers assert all of these rules in every simulation of the read side
and of the CPE top.

The ring proof leaves the ring registers free, with the base on a 64-byte entry as
RING_BASE_LO keeps it, so it does not rely on the firmware rule that the base and size
change only while the ring is idle. The register file is not in it, and a descriptor is
taken only while it is offered. The descriptor beats carry any data, and a beat that no
read owes, which stands for a response from before a reset, may come in any cycle and is
proved to be dropped. ``a_ring_address`` compares the request with the entry of RING_HEAD
in the cycle before it, which is when the ring takes the address. The arbiter proof lets
the slave end a group read burst after any number of beats, because no property of the
arbiter depends on the group burst length, and returns no beat of an ID with no burst in
flight, as the interface specification's Reset section requires. No proof takes the
read side whole (``pmd_dma_read_side``), so the read port's rules rest on the three proofs
and their matching assumptions, and ``pmd_axi_checker`` still checks the whole port in
simulation, including a late response after a reset, which the read side's unit bench
sends on purpose (``test_dma_read[reset_mid_traffic]``).

Six progress bounds are proved. Each is a counter or a next-cycle rule in a checker,
so the induction covers a run of any length and no proof depth limits the bound.

================================ ================================= ===============================
Property                         Bound                             Where the bound comes from
================================ ================================= ===============================
``a_drain_bound``                A cut stream with every read      Interface specification, Abort
(``pmd_dma_read_checker``)       answered is drained within 1 + 2  in the CPE. One header beat,
                                 x 96 + D cycles in which its      two stream beats for each of at
                                 ``tready`` is high, D being its   most 96 buffer beats, and one
                                 buffer depth (257 for REs, 225    cycle for each of the D beats
                                 for channel matrices)             the buffer can hold
``a_cut_release_progress``       The drain ends in the cycle after Interface specification, Abort
(``pmd_dma_read_burst_checker``) both streams are drained and      in the CPE
                                 every read was answered
``a_record_prompt``              The oldest job's record is pushed Interface specification, Order
(``pmd_job_queue_checker``)      in the cycle after its last       and completion (a record within
                                 status, its cut input's end or    five cycles of becoming
                                 its entry as a placeholder        eligible)
``a_fetch``                      A descriptor read is requested in Interface specification,
(``pmd_dma_ring_checker``)       the cycle after the fetch         Descriptor ring
                                 condition holds
``a_read_end``                   The descriptor waits for a slot,  Interface specification,
(``pmd_dma_ring_checker``)       or the ring halts, in the cycle   Descriptor ring (the ring halts
                                 after the beat with RLAST         when the last beat arrives)
``a_ar_fair``                    A waiting read request is taken   Microarchitecture, CPE DMA read
(``pmd_dma_arbiter_checker``)    before a second request of the    side (the ring goes first, a
                                 other unit, and ``a_ar_offered``  grant is kept until ``arready``,
                                 puts a request on the bus in      and the ring reads one
                                 every cycle in which one waits    descriptor at a time)
================================ ================================= ===============================

Group contexts are proved in two parts that meet at the packer's ports.
``pmd_context_checker`` follows the contexts from their broadcast on the group
information interface to their release on ``ctx_free``, oldest first, as the release
interface defines, and is bound to both ``pmd_normalize`` and ``pmd_pack``. The
allocator proof (``pmd_normalize.sby``) assumes that the packer frees a context only
while one is held, and proves that ingest allocates a context only while it is free and
in order. The packer proof (``pmd_pack.sby``) assumes that allocation and proves that the
packer frees only a held context, the oldest, once its group's status beat has left.
Each proof's assumption is the other's assertion, and the checker asserts both in every
simulation of ingest, the packer and the tops. Both rules are about registered outputs
(the group information valid and ``ctx_free``), so the assumption in a cycle never
constrains what the other side asserts in that cycle, and the split is sound. A
malformed group, a group of an aborted job and a faulted group take and free their
contexts as any other group does, and the cover tasks reach the context of a malformed
group and the release of an ABORTED group. Both proofs run at the full 32 contexts,
because the properties concern one window of contexts in order, which needs no
reduction.

The packer's RE order is proved on ``pmd_pack_drain`` alone (``pmd_pack_order.sby``).
The harness models the packer's group table and the RE issue with at least the behaviour
of the real units: contexts are allocated in order while free, the issue hands out seqs
in order, skips a malformed group, cuts an aborted group in any later cycle and reports
its count, an entry may be written in any cycle after its issue, and an abort may hit any
context at any time. Each entry's RE tag is replaced by its issue number, because seqs
are handed out and read in order, so a read takes RE i of context c exactly when its
number is the first number of c plus i and i is below the REs issued to c. LLR values
and status fields are free, because the beat count of a group depends only on its RE
count and RE size. The converters' write order into the reorder buffer and the tags that
the detectors deliver are not in the proof. They are checked in every simulation by
``a_lmmse_write_order``, ``a_kbest_write_order``, ``a_read_group`` and ``a_read_index``
of ``pmd_pack_checker``, which also asserts the proof's group properties as
``a_group_reads``, ``a_group_takes``, ``a_group_beats`` and ``a_group_sent``.

The job queue proof of the handset build has no DMA, so no group status is BUS_ERROR and
no status is pending on its way to memory. It also assumes the packer's timing: the status
of a job's last beat arrives in the first cycle in which that beat is no longer offered.
That is why the handset queue needs no record of an offered last beat. The same rule is an
assertion of ``pmd_job_queue_checker`` in every simulation without the DMA, the handset top
included.

All DMA proofs run at the design's own sizes, and only the stream cover task uses a
16-beat buffer and packets of up to 3 beats to reach its cover points sooner. The write,
read and packer proofs replace ``pmd_ram_1r1w`` with ``dv/formal/pmd_ram_1r1w_free.sv``,
which returns any word on a read and holds it otherwise, because no property depends on
the data. The stream proof takes the read engine's rules as assumptions, and the read
proof asserts them. The read proof lets ingest start a job only once the previous job's
last burst has been issued or the job was aborted, and takes descriptors whose buffers
start on a beat, as the descriptor checks require. The write proof sends LLR beats only
for slots whose job has started since the last reset. The drain bound counts the cycles
in which the stream's ``tready`` is high, because ingest pops both input buffers in every
cycle of its flush.

``make formal`` runs each task of a proof file as a make target of its own, and all the
tasks share one make job server of ``FORMAL_JOBS`` jobs (3 unless you set it). Every
Yosys, solver or simulation process of ``sby`` takes one job, so at most three run at
once, the number of cores that CI leaves beside ``make coverage``. The tasks named in
``FORMAL_FIRST`` in the Makefile start first, longest first, and the short tasks fill in
beside them. ``make formal FORMAL_PROOFS=dv/formal/pmd_pack.sby`` runs the tasks of one
proof file, and every run ends with each task's result and wall time.

The packer order proof and the write proof each hold at depth 2, by plain induction, with
one lemma that was added for it. In the drain, a fetch is decided only when no RE waits
at the buffer output or the waiting one is taken, so no read is in flight while an RE
waits. In the write engine, the retire pulse comes one cycle after the retire of its entry
and an entry is allocated only while it is free, so the entry that the pulse names is not
valid in that cycle. Without these lemmas the two proofs needed depth 4 and 3. The write
engine's AXI task does not use the lemma and passes at depth 2 as it stands.

The job queue and packer order proofs map their small arrays to flops (``memory_map``
after ``prep``), which changes how the model is encoded for the solver and not its logic.
With the job queue's four-entry slot arrays as SMT arrays, bitwuzla took about ten times
as long on each induction, and the packer order induction about half as long again. The
write proof, tried the same way, was not faster and keeps its arrays. Note that smtbmc
with yices or boolector used more processor time than bitwuzla on every induction that was
tried (job queue, packer order), and ``abc pdr`` did not finish the job queue, packer
order or write proof within 4 to 7 minutes, so every task keeps smtbmc with bitwuzla.

The results below were measured on the shared 8-core machine while two full-top syntheses
and other builds ran, at a load average of 13 to 19. Each changed task was run by
``sby -j 1`` from the proof files as they were before these changes and as they are now,
the two runs side by side or straight after each other. The packer order proof and the job
queue's CPE and cover tasks are the exceptions, each of their runs made on its own at a
load average of 13 to 17, 11 to 60 minutes apart. Times are wall time with the processor
time of the task's processes in parentheses, in seconds. The last column is one run of
``make formal`` with three jobs. The serial ``make formal`` with two jobs per proof file
took 2,294 s on this machine in an earlier run and 24 minutes in a CI run. In the last CI
run, beside the simulations, ``make formal`` took 179 s (Continuous integration).

========================= ====== =========== =========== ================
Task                      Result Before      After       ``make formal``
========================= ====== =========== =========== ================
``pmd_dma_read_prove``    PASS   unchanged               6
``pmd_dma_read_cover``    PASS   102 (80)    57 (37)     68
``pmd_dma_stream_re``     PASS   unchanged               12
``pmd_dma_stream_ch``     PASS   unchanged               6
``pmd_dma_stream_cover``  PASS   4 (3)       4 (3)       5
``pmd_dma_write_prove``   PASS   434 (264)   406 (236)   489
``pmd_dma_write_axi``     PASS   30 (15)     30 (14)     30
``pmd_dma_write_cover``   PASS   627 (447)   373 (248)   483
``pmd_job_queue_handset`` PASS   408 (219)   51 (20)     37
``pmd_job_queue_cpe``     PASS   221 (185)   53 (20)     31
``pmd_job_queue_cover``   PASS   124 (95)    19 (9)      15
``pmd_normalize_prove``   PASS   unchanged               4
``pmd_normalize_cover``   PASS   25 (20)     15 (10)     18
``pmd_pack_prove``        PASS   unchanged               11
``pmd_pack_cover``        PASS   17 (14)     10 (8)      14
``pmd_pack_order_prove``  PASS   782 (412)   335 (180)   343
``pmd_pack_order_cover``  PASS   52 (35)     14 (9)      13
========================= ====== =========== =========== ================

``make formal`` took 544 s in this run, below the 12 minutes aimed at for CI even at this
load. The write proof and write cover tasks are now the longest, and the three long tasks
keep the three jobs busy for most of the run.

The ring and arbiter proofs came later and are not in that run. Each of their tasks was
timed alone by its own target (``make formal-task/pmd_dma_ring.prove`` and so on) at a
load average of 17. They take seconds, so ``FORMAL_FIRST`` does not name them and they
fill in beside the long tasks. Every task stays below 50 MB.

========================== ====== ===========
Task                       Result Time
========================== ====== ===========
``pmd_dma_ring_prove``     PASS   15 (6)
``pmd_dma_ring_cover``     PASS   5 (3)
``pmd_dma_arbiter_prove``  PASS   3 (1)
``pmd_dma_arbiter_cover``  PASS   3 (1)
========================== ====== ===========

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 38 one-line faults in the unit RTL, 32
in the core units (16 control and 16 data) and six in the DMA units, which run against
``test_dma_read`` and ``test_dma_write``. A row gives the file and line, the kind (control
or data), the old and the new text, and the unit test file that must catch the fault.
``dv/mutants/draw.py`` draws the lines with ``shuf`` and a fixed random source, half of
them from control logic unless ``--kind`` names one kind, and takes each fault from a
fixed operator list. Rows are drawn once and are never redrawn, and the table is
committed before a new row runs. When an RTL change moves a row's line, the change also
updates the row's line number. The old and new text stay as drawn. A row leaves the table
only if its mutant does not build or its line is gone. It then moves to
``dv/mutants/removed.tsv`` with the reason, and a later draw adds a replacement of the
same kind. The draw and ``make mutants`` stop with an error when a table that they read
is missing or a row does not parse. Only the first draw, with neither table present,
starts both.

``make mutants`` applies each mutant to a copy of the tree, on the row's stated line, and
runs the row's test file on that copy. The handset tests run first and stop at the first
failure. A survivor that has neither a proof nor a waiver then runs the CPE tests and the
checker probes of the file. One of these kills the mutant:

- a cocotb test that fails its own check, including its cycle watchdog;
- a bound assertion or checker ``$error`` that the simulator reports, which Verilator
  prints as a ``%Error: <file>:<line>: Assertion failed in <scope>`` line before it stops
  the model;
- a checker probe that no longer fires, which pytest reports as ``DID NOT RAISE``.

The runner judges the first failed test from the JUnit report that pytest writes for the
run, with the output that the test printed. A test that the simulator ends with no
assertion in its output is not a kill, and neither is a simulator that crashes on a signal.
``pmd_sim`` names the signal in its failure (for example ``crashed on signal SIGSEGV``),
and the runner then goes on with the tests after the crashed one. A row whose tests only
crash ends as crashed. It fails the run as a survivor does, unless it is waived, and it
does not go on to a proof.

A row whose old text is not on its stated line fails as misplaced and runs no test. The
runner does not search for the text elsewhere, because an identical line nearby may not be
the one that was drawn. ``dv/mutants/run.py --check`` checks the line of every row and of
every control and runs nothing. Run it after an RTL change that moves code.

Mutants run side by side, one per CPU and at most six (``MUTANTS_ARGS="--jobs 4"`` sets
fewer). The rows with a proof or a waiver start first, then the rows of ``test_kbest`` and
``test_qrd``, because they take longest and would otherwise be left to the end. A mutant
that does not build, a test run past 900 s and a proof past 1,800 s each fail the run, and
none of them counts as a kill. Each proof runs eqy on four jobs. The limit was 600 s until
the M20 proof, whose script proves 600 partitions one net each, ran past it in a CI run on
a loaded machine. The copies compile through the ccache
folder of the tree (``build/ccache``), so the Verilator runtime is compiled once for all of
them.

A handset survivor with an eqy script in ``dv/mutants/equivalence`` must be proved
equivalent. The script names the reduced parameters it runs at and the reason they are
enough. Every partition is proved by the sby strategy with ``abc pdr``. The sat strategy
is not used, because it passed a non-equivalent control. The same script also runs
against the row's control in ``controls.tsv``, another edit of the unit that does change
its outputs on the control's own stated line, and it must end there in a counterexample.
A proof that cannot fail on the control proves nothing, so the mutant then counts as
unproved.

``make mutants`` passes when every row is killed, proved or waived. At most two rows may
be waived, each with its reason in ``dv/mutants/waivers.tsv``.

Results
~~~~~~~

======= =========================== ==================================================
Outcome Mutants                     Means
======= =========================== ==================================================
Killed  32 rows                     The first failing test is shown as the run goes
Proved  M01, M07, M14, M20, M28     eqy proof passes and its control fails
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
======= ================= ============================================= ======================

The results are those of the CI run (see Continuous integration), in which
``make mutants`` ran all 38 rows with its default six workers. The five proof rows take 2
to 7 minutes each, proof and control included.

M31 sets ``s1.valid`` of ``pmd_kbest_expand`` in reset. The single beat that follows
reset carries no start and reaches sorter engines that are idle, so it is dropped. It
passed the handset and the CPE tests and the checker probes of ``test_kbest``. A proof
over one K-best level did not finish in CI time, so the row is waived.

Four drawn rows did not build and were moved to ``removed.tsv``: M05 and M11 (Verilator
width and range errors), M16 (the latency constant wraps, and slang rejects the array
widths) and M30 (a generate loop past its arrays). M31 to M34 replaced them. M02 left the
table because its line is gone (the RE issue no longer raises faults) and M41 replaced
it. Of the DMA rows M35 to M40, M40 did not build (a Verilator width warning) and M42
replaced it. M23 left the table when the K-best sorter loops were bounded by the parents
of their level, which removed its line. M43 was drawn from the same file in its place, run
alone and killed by ``test_kbest``.
M34 left the table when the QRD began to take the extension value of sigma_e in the units
of its working matrix, which removed its line, and M46 was drawn in its place with
``--kind data``.

Before the draw had ``--kind``, a draw of one row always took a data line, so M41 left the
core rows at 14 control and 16 data faults. M44 and M45 were then drawn over the core
units with ``dv/mutants/draw.py --count 2 --kind control``, which brought the core rows to
16 control and 16 data. M44 keeps ``qrd.valid`` of ``pmd_normalize`` high after the QRD
takes a group, and M45 inverts the job ID compare by which ``pmd_ingest`` finds an RE
packet of a queued job. Both were run alone with ``make mutants MUTANTS_ARGS="--jobs 1
--only M44 M45"`` and killed by ``test_ingest[handset-random_jobs]`` (32 s and 39 s), M44
by the context assertion of the RE issue checker and M45 by the cycle watchdog.

Adding rows
~~~~~~~~~~~

To draw rows for a unit that has none, name its files and its test, for example::

    dv/mutants/draw.py --count 2 --files rtl/pmd_clock_gate.sv --test dv/tests/unit/test_clock_gate.py

The new rows take the next free IDs after both tables, half of them control lines, and
no line of a kept or removed row is drawn again. The existing rows are not touched. When a
row moves to ``removed.tsv``, draw its replacement from the same kind, for example::

    dv/mutants/draw.py --count 1 --kind control

Commit the table before you run the new rows with ``make mutants MUTANTS_ARGS="--only
M46 M47"``, then add a killing test, a proof or a waiver for each survivor.

Continuous integration
----------------------

``bash .ci/run`` installs ccache with the other missing system packages and starts ``make
formal``, ``make lint`` and ``make elab`` in the background, because each of them uses one
or two cores. It then runs ``make coverage`` with all but two cores and ``make mutants``,
and prints the log of each background step once it has waited for it, lint and elaboration
after the coverage step and the proofs at the end. Every step prints the seconds since the
start of the run.

The last run passed in 1,073 s (18 minutes) against the 30 minutes aimed at, on a clean
clone with an empty HOME and an empty compiler cache, on the 8-core machine. Building the
simulation models took 456 s of its coverage step, and the run left 3.3 GB in ``build``. The runner deletes the precompiled
headers of each model once it is linked, because they took 5 GB of a run. An earlier CI
run failed most of its mutant builds and proofs with no failing test, as a full disk would
make them fail, so ``.ci/run`` now stops at once when less than 6 GB is free.

==================================== ======== ==========================================
Step                                 Time     Result
==================================== ======== ==========================================
Packages, disk and tool check        8 s
``make lint``, in the background     63 s     PASS
``make elab``, in the background     116 s    PASS
``make coverage`` (6 test jobs)      760 s    440 passed and 1 expected failure, the
                                              known issue ``throughput_kbest8_slow_read``
                                              of the CPE top, 92.1 % lines, 92.5 %
                                              branches, 157 of 157 required cover points
``make mutants``                     295 s    32 killed, 5 proved, 1 waived
``make formal``, in the background   338 s    21 tasks PASS, done during the coverage step
==================================== ======== ==========================================

An earlier run, before the builds were shared, took 44 minutes 27 seconds, 1,652 s of it in ``make
coverage``. It ran lint and elaboration ahead of the coverage step, with five test jobs,
and gave each test file to one worker (``--dist loadfile``), so the CPE top-level file, 44
cases behind a coverage build of about 12 minutes, ran alone for the last part of the
coverage step. ``make test`` now distributes the work as follows:

1. A build pass (``PMD_BUILD_ONLY=1``) builds every Verilator model of the suite, one per
   worker, and runs no simulation. A test item whose model is being built by another worker
   is skipped at once, and the test files that build no model are left out. The top-level
   models and the QRD and K-best models are built first, because they take longest.
2. A test pass deals the test items out one at a time, with at most two waiting at a
   worker (``--dist load --maxschedchunk 1``). The CPE K-best, QRD and R inversion benches
   and the handset K-best and R inversion benches, each of which runs for a minute or more
   as one item, are dealt first, then the top-level cases, and the cases of one file run on
   every worker.

The order is set in ``dv/tests/conftest.py`` (``BUILD_FIRST`` and ``START_FIRST``).

The runs of one model share its build folder in ``build/sim``. A run takes a lock on the
folder, and the first run of a pytest session checks or rebuilds the model while the
others wait for it. Each run writes its own results and coverage files, named after its
pytest test and cocotb cases, so the coverage merge and the cover point check read the
same runs as before. A second configuration under one build name in a session fails its
test, because its build would replace a model that other workers run. A build that failed
once in a session fails the other tests of that model at once.

The builds compile through ccache when it is installed, with the cache in ``build/ccache``.
Every model compiles the same Verilator runtime, which takes most of the build of a small
unit bench, so only the first model of each set of flags compiles it.

The builds split generated C++ functions at 2,000 statements (``--output-split-cfuncs``).
A top-level model has one assertion sampling function and one input settle function of
over 10,000 lines each, and gcc at ``-Os`` takes many times longer on the file that
holds them than on the same code split into functions. The split does not change the
simulation. The coverage files of ``random_64qam``, ``selector_full`` and
``throughput_kbest16`` of the CPE top were equal byte for byte with and without it.

Coverage
--------

``make coverage`` runs ``make test`` with Verilator line and user coverage, writes one
coverage file per simulation run, merges them, reports the line and branch totals over
``rtl/`` and the checkers' cover points, and fails when lines or branches are below 90 % or
when a cover point that the cover point list requires of a build was not hit there. CI
runs it in place of a plain ``make test``.

================================================ ============ ============================
Measure                                          Result       Run
================================================ ============ ============================
Lines of ``rtl/``                                92.1 %       ``make coverage``
Branches of ``rtl/``                             92.5 %       ``make coverage``
Cover points by checker and build                196          ``make coverage``
Required cover points hit, by checker and build  157 of 157   ``make coverage``
================================================ ============ ============================

Lines and branches are also counted per instance. Functions that run only at elaboration,
such as the macro choice of the RAM wrappers and the parent limit of the K-best sorter,
count as never-run lines, and the sorter engines of the first two levels, which have one
and eight parents, leave part of each loop unrun. These account for most of the drop from
94.4 % to 91.3 % of lines in the ``make coverage`` runs before and after the sorter
engines were sized by level.

Cover points
~~~~~~~~~~~~

Each cover statement of a bound checker is counted once per build. The build is the top
module of the simulation, the first name in the point's hierarchy in the coverage file:
``pmd_top_hs_tb``, ``pmd_top_cpe_tb``, or the top of a unit bench (for example
``pmd_qrd_tb``). The hits of every instance of a checker in a build are added, so the RAM
checker's point is hit in a build once any RAM wrapper of that build reads a word in the
cycle after it is written. A unit bench counts as one build over all of its parameter sets,
because they share its hierarchy.

``dv/cover_points.csv`` lists every checker, cover statement and build, and its Required
column holds one of these values:

============= ==========================================================================
Required      Meaning
============= ==========================================================================
``yes``       The point must be hit in this build.
``no``        The point cannot be reached in this build, for the reason given. A hit
              fails the check, because the reason would then be wrong.
``elsewhere`` The point can be reached here, but the tests that reach it run in the build
              that the reason names, where it is required.
``open``      Whether the point can be reached here is not settled. It is printed on
              every run and does not fail the check (README, known issues).
============= ==========================================================================

``dv/cover_points.py`` runs at the end of ``make coverage``. It reads the list and the
merged coverage file, prints the hits of each build and fails when:

- a point required in a build was not hit there;
- a point in the coverage data is not in the list, or a listed point is not in the data;
- a point listed as unreachable was hit;
- a point required elsewhere is required in no build;
- a line of either file cannot be parsed.

When you add a checker or a cover statement, add a row for every build that compiles it,
with ``yes`` wherever a test reaches it. The check names each point that the list lacks.
You can run it alone on a merged file with
``python3 dv/cover_points.py build/coverage/coverage.dat``.

The table above is from the CI run (see Continuous integration), in which ``make
coverage`` passed 440 tests on the default seeds, with the 1 expected failure of the
known issues. The five
cases below were
added to reach points that the suite had missed. Before them, 119 of the then 124 required
points were hit.

======================================== ================== ============================ ========
Point                                    Build              Case                         Run time
======================================== ================== ============================ ========
``pmd_qrd_checker.c_full``               ``pmd_qrd_tb``     ``test_qrd`` every_slot_held 5 s
``pmd_ingest_checker.c_re_buffer_full``  ``pmd_top_hs_tb``  ``re_buffer_full``           45 s
``pmd_ingest_checker.c_input_sat_twice`` ``pmd_top_cpe_tb`` ``y_overflow_groups``        53 s
``pmd_kbest_checker.fast_then_slow``     ``pmd_top_cpe_tb`` ``kbest_fast_then_slow``     82 s
``pmd_select_checker.c_full``            ``pmd_top_cpe_tb`` ``selector_full``            135 s
======================================== ================== ============================ ========

``qrd_slots_full`` was added after that run to reach ``pmd_qrd_checker.c_full`` in
``pmd_top_cpe_tb``, which made the point required there and raised the required points to
153. It has been run alone with ``PMD_COVERAGE=1`` (36 s of simulation after a 6-minute
build, the point hit in 956 cycles). The write FIFO checker's two points later raised the
required points to 157, and two CPE top points were then listed as open (README, Known
issues), which left 155. ``both_detectors_write`` was added next and makes
``pmd_pack_checker.c_both_detectors_write`` required again in
``pmd_top_cpe_tb``, which raises the required points to 156. Run alone with
``PMD_COVERAGE=1``, it hit the point in 21 cycles. The channel count then added
``pmd_dma_read_burst_checker.c_channel_count_hold``, required in ``pmd_top_cpe_tb`` and
``pmd_dma_read_tb``, and the same checker's ``c_reads_full`` was listed as open in
``pmd_top_cpe_tb``, which leaves 157 required points in the list. The CI run above came
after all of these and hit every one of the 157.

The run times are those of the coverage builds on the shared machine. every_slot_held also
passed with the CPE parameters (32 s), in a build without coverage. ``y_overflow_groups``
was measured under the name ``y_overflow``, which also selects ``fault_capture_y_overflow``,
so it was renamed, and it passed alone under its new name in 8 s on a less loaded machine. In ``selector_full`` the QRD held at most 11 groups and the selector
two. A 24-group version of the same job did not fill the selector.

Both detectors write the reorder buffer in one cycle when an LMMSE RE and a K-best RE
reach the packer together. From the RE issue to the packer, measured at the CPE top, an
LMMSE RE takes 36 cycles and a K-best RE 326 (K of 8 or less) or 462, so the LMMSE RE must
be issued 290 or 426 cycles after the K-best RE, both 2 modulo 8. REs issued back to back
are 8 or 16 cycles apart, so the two meet only across a gap in the issue. Before the list
LLR unit gained two stages the difference was a multiple of 8, and any K-best group
followed by an LMMSE group met. In ``both_detectors_write`` each job starts with a K-best
group and an LMMSE group, which leave the QRD 144 cycles apart. The R inversion takes 20
cycles for a K-best group and 272 plus the layer count for an LMMSE group (measured at the
top), so group 1 starts 396 + L cycles after group 0, after the last RE of group 0. At 6
layers that is 402 cycles, 2 modulo 8, and 10 RE pairs meet at K=8 and 11 at K=16. At 8
layers (404 cycles) none met in a trial run. Later groups follow without a gap.

The QRD holding a group in every one of its 16 slots (``pmd_qrd_checker.c_full``) is
reached in its unit bench by every_slot_held, which holds ``out.ready`` low while groups
are offered back to back, and at the CPE top by ``qrd_slots_full``. In the unit bench the
QRD takes exactly 16 groups, the checker counts 16 inside, and every result is bit-exact
with the model once the output is released.

At a top only the selector holds the QRD's output, and only the R inversion holds the
selector. Nothing holds the R inversion, because no unit behind it answers the parameter
broadcast with a ready. The QRD takes a group at most once per interval, which
``a_interval`` asserts in every run, so the oldest of 16 groups inside was taken at least 15
intervals before the newest. It has then been finished, and waiting for the selector, for
at least 15 intervals less the QRD latency. The figures below are from Latencies and
intervals in the microarchitecture document.

======================================= ============ ============
Figure                                  Handset      CPE
======================================= ============ ============
QRD interval (cycles)                   40           144
QRD latency (cycles)                    463          1,544
R inversion interval (cycles)           32           155
Wait of the oldest of 16 groups inside  137          616
======================================= ============ ============

In the handset the groups leave the QRD at least 40 cycles apart. Each register of the
selector passes a group on within two cycles when the next stage is empty (Latencies and
intervals), and the R inversion takes a group every 32 cycles, so every stage between the
QRD and the R inversion is empty again before the next group leaves the QRD. A finished
group therefore waits only for its handover, a few cycles. Thirteen groups inside would
already need a wait of 12 x 40 - 463 = 17 cycles, so the handset QRD holds at most 12
groups, and the point is listed as unreachable there. This is a bound from the figures
above, not a search. The QRD's spacing is asserted in every run, the latencies and the R
inversion's interval are those that their unit tests measure. The selector points
``c_backpressure`` and ``c_full`` are listed as unreachable in the handset, and the last
full ``make coverage``, whose check fails on such a hit, found neither in a handset run.

In the CPE the R inversion is the slower unit, by 155 - 144 = 11 cycles a group, so the
QRD falls behind whenever it is fed at its own interval. The wait of 616 cycles takes
about 616 / 11 = 56 groups to build up once the selector and the R inversion are full, and
more to fill them. Every group keeps its REs in the RE buffer (512 REs, 24 for a 2-RB
group) until the RE issue has read or skipped them. The RE issue reads one RE every 8
cycles, 192 cycles for a 2-RB group, which is slower than the R inversion, so in a job that
runs whole the groups that the R inversion has finished fill the RE buffer, and ingest
stops feeding the QRD when it holds about 11 groups (at most 11 in ``selector_full``). The
RE issue skips the REs of an aborted job's groups at their broadcast, so
``qrd_slots_full`` aborts every job as soon as the DMA reads the next one. Then only the
groups between ingest and the R inversion's broadcast hold the RE buffer, and 16 groups in
the QRD, two in the selector and three in the R inversion fill 504 of its 512 REs. The case
reads 11 jobs of 10 or 12 groups (2 layers, QPSK, 2 RBs) at full rate and aborts each of
them. The QRD holds 16 groups from cycle 17,056, after 118 groups, and in that cycle the
selector holds two groups, the R inversion three, and the RE buffer is full. A last job of
two groups runs whole, and every line in memory, the completion records and the registers
match the model. The case fails if the QRD never holds 16 groups.

The MVE reading a group's parameters in the cycle after their broadcast
(``pmd_mve_checker.c_staged_read``) is reached in its unit bench only, which drives an RE in
that cycle. At a top the RE comes from the RE issue. The R inversion loads the store bits
of the RE issue and the MVE in the same cycle (RE path rules in the microarchitecture
document), and the RE issue marks the context ready at the end of that cycle at the
earliest. The RE issue decides an issue from its context copies and reads the RE buffer in
the same cycle, so the earliest issue of the group is in the cycle after the broadcast,
and its RE data leaves the RE buffer's registered read one cycle later. The RE therefore
reaches the MVE two cycles after the broadcast at the earliest, and the point is listed as
unreachable in both tops. This rests on the RE path rules and the Storage section of the
microarchitecture document, not on a proof. No top run of the last full ``make coverage``
hit the point, and its check fails a run that does.

.. csv-table:: Cover points by build
   :file: ../dv/cover_points.csv
   :header-rows: 1
   :widths: 20, 18, 16, 9, 37

Gate-level runs
---------------

``make gate`` and ``make gate-x`` run a netlist written by ``make synth`` and are not part
of CI. Both take the netlist of ``GATE_TOP`` (``pmd_top_hs`` unless you name another) from
its synthesis folder, or the file that ``GATE_NETLIST`` names, and fail when there is none.
The netlist is simulated with the macro models of ``dv/macros``, without delays, and
its cells are taken from the ASAP7 cell models of the flow
(``$FLOW_HOME/platforms/asap7/verilog/stdcell``) as each target describes below.

Verilator takes the combinational cells from the flow and the flops, latches and clock
gate from ``dv/tests/gate/pmd_gate_cells.sv``. With the flow's sequential models, which
are table primitives, the DMA write engine netlist stopped after its first LLR burst in all
ten ``test_dma_write`` cases, for every seed tried, while Icarus ran the same netlist and
testbench like the RTL. Those builds also took 27 minutes and wrote 68 MB of C++, against
5 minutes and 12 MB with the project's models (``make gate GATE_TOP=pmd_dma_syn``, before
and after the build took the project's sequential models).

``make gate`` builds the netlist in Verilator and runs it under cocotb tests whose expected
values come from the model, as at RTL (``dv/tests/gate/gate_tests.py``):

==================== ========================================================================
``GATE_TOP``         Test
==================== ========================================================================
``pmd_top_hs``       ``test_top_hs`` ``lmmse_then_kbest16``: one LMMSE job (64-QAM) and one
                     K-best job (16-QAM, K=16), two 12-RE groups each, every LLR and status
                     beat, the completion records and the registers compared with the model
``pmd_top_cpe``      ``test_top_cpe`` ``lmmse_then_kbest16``: one LMMSE job (64-QAM) over APB
                     and one K-best job (16-QAM, K=16) through the ring, two 2-RB groups each
                     at 8 layers, every LLR line and status block in memory, the completion
                     records, the interrupt and the registers compared with the model
``pmd_dma_syn``      ``test_dma_read`` and ``test_dma_write`` through the DMA wrapper
                     ``syn/pmd_dma_syn.sv``, with the other side of the DMA held idle by
                     ``dv/tests/gate/pmd_dma_read_gate_tb.sv`` and ``pmd_dma_write_gate_tb.sv``
==================== ========================================================================

The gate-level runs leave the bound checkers out, because they bind to RTL signals that a
netlist does not keep. ``make gate`` sets ``PMD_WITHOUT_CHECKERS=1`` for this, and the
runner (``dv/tests/pmd_sim.py``) refuses a netlist build without it and an RTL build with
it. ``make gate-x`` compiles its own file list, which names no checker. The hierarchy of a
netlist also has other names, so the gate-level runs keep only what the tests see at the
ports. The two top cases run with ``PMD_GATE=1``, under which both top-level environments
hand out the testbench's ports and nothing else, and every read of a bound checker
(``inside`` in ``dv/tests/top/pmd_env.py``) is refused, so a case that asks for a signal
inside the DUT fails. Such signals are read by the handset's ``re_buffer_full``, by the
handset cases that take the events of the requests-that-meet checker through the port
record (most abort and meet cases, ``fault_capture_latency`` and
``fault_capture_y_overflow``), by the RANK_DEFICIENT capture cases and the rank sweep of
both tops, which read the QRD checker, and by the CPE ``abort_flush`` and ``abort_held``
cases, ``one_cycle_reset_kbest``, ``one_cycle_reset_lmmse``, ``selector_full``,
``qrd_slots_full``, ``write_bursts_full``, ``fault_merge_both_sides`` and
``ring_duplicate_popped``. At RTL both ``lmmse_then_kbest16`` cases pass with the switch
and without it. Of the DMA read cases, ``ring_fetch``, ``fault_merge``, ``sustained_rate``
and ``abort_mid_job`` read
signals inside the read side (and ``fault_merge`` drives a write fault input that the
whole DMA does not have), so they are not run on the netlist, and ``reset_mid_traffic``
counts the bursts in flight at the port instead of in the read engine. The write testbench
keeps its AXI checker on the netlist's ports. The runner leaves out cocotb's
``--public-flat-rw``, which would keep every net of the netlist, and makes only the
testbench public (``dv/tests/gate/pmd_gate.vlt``).

A flat Verilator build holds the whole netlist in one process, and the handset netlist
does not fit in the memory of the build machine that way. ``make gate`` therefore builds
the netlists of both tops block by block (``dv/tests/gate/gate_blocks.py``). Every module
that synthesis kept, and that has 10,000 or more cells in and below it, becomes a block. A block
is verilated and compiled on its own into a library (Verilator ``--lib-create``), together
with the smaller modules below it, and the block above it, or the testbench build, takes
the Verilog wrapper that Verilator writes for the library and links the library. The
blocks are built children first and largest first, in ``build/sim/gate_blocks``, with
``GATE_JOBS`` builds at a time (3 unless you set it). Verilator needs about 21 kB a cell (results document, Gate-level runs),
so a block is started only while the blocks in their Verilator step hold no more than
``GATE_CELLS_AT_ONCE`` cells (150,000 unless you set it). Modules whose netlists are the
same share one library, and a library is reused while its netlist, the wrappers of its
children, the cell and macro models and the build commands are unchanged, so a new
netlist rebuilds only the blocks that differ. The DMA netlist is built flat unless you
set ``PMD_GATE_BLOCKS=1``.

Yosys writes escaped names for the flattened interface ports of a kept module
(``\in.valid``), which the wrapper would declare as written, so the split gives every
such port a plain name (``in_valid``) in the module and at its instances, and stops if
the plain name is already taken. Each wrapper hands the block's inputs to the library
through a DPI call when one of them changes, evaluates the library at each edge of its
clocks, and takes the outputs back from both calls. The cells and nets inside a block
are simulated as in a flat build. The K-best clock gate is a cell of the top module of
the netlist, so the gated clock is made in the testbench build, as in a flat one. A
path that leaves a block through a wrapper and comes back reads to Verilator as a
combinational loop, so the block builds waive ``UNOPTFLAT``, and the scheduler settles
the loop in more than one pass.

``make gate-x`` compiles the netlist in Icarus with a testbench of its own
(``dv/tests/gate/<GATE_TOP>_x_tb.sv``), so every flop, latch and macro output is X at time
zero. The macro models need no change for this, because their arrays and outputs have no
initial value and start X in a four-state simulator. ``rst_n`` is held low for
``GATE_RESET_CYCLES`` rising edges (1 unless you set it) and then released, and every
control output is checked for a 0 or 1 in the middle of every cycle from the first cycle
after reset. The interface specification (Reset) gives no minimum length of reset, so the
run holds it for one edge, the least that a synchronous reset can have. Any unknown value
is printed with its signal and cycle, and fails the run. The testbench also writes every
output that it checks, in every cycle, to ``trace.txt`` in the run folder.

==================== ====================================================================
``GATE_TOP``         Control outputs checked, and traffic after reset
==================== ====================================================================
``pmd_top_hs``       ``pready``, ``pslverr``, ``ch_tready``, ``re_tready``, ``llr_tvalid``,
                     ``irq``, and the read data of STATUS. 200 idle cycles, then a read of
                     STATUS and a write of IRQ_ENABLE, then 8 cycles. The trace also holds
                     ``prdata`` and the LLR stream's data, last and user bits.
``pmd_top_cpe``      ``pready``, ``pslverr``, every AXI valid and ready (``awvalid``,
                     ``wvalid``, ``bready``, ``arvalid``, ``rready``), ``irq``, and the read
                     data of STATUS. The same traffic as the handset, with every AXI ready
                     held high and no response offered.
``pmd_dma_syn``      Every AXI valid and ready, ``ring_halt``, ``ring_busy``,
                     ``ring_submit_valid``, ``flush_busy``, ``ch_tvalid``, ``re_tvalid``,
                     ``llr_tready``, ``retired_valid``, ``fault_valid``. 200 idle cycles.
``pmd_re_issue_syn`` ``re_valid``, ``abort_issue_end_valid``, ``rebuf_read_pointer``. 200
                     idle cycles.
``pmd_job_queue_tb`` ``pready``, ``pslverr``, ``irq``, ``start_valid``, every bit of
                     ``pending_valid``, ``job_abort_valid``, ``fault_valid``,
                     ``completion_push``, and the read data of STATUS. The same traffic as
                     the handset top. The netlist is of the register file and job queue
                     test top, with ``SYNTH_PARAMS="CPE 1"`` for the CPE's job queue.
==================== ====================================================================

Cell models
~~~~~~~~~~~

Icarus needs about 10 kB for each cell instance of the flow's models when it compiles a
netlist, and 3.7 kB when it runs it, so the handset netlist would need about 24 GB to
compile (the cost of one more cell, below). Nearly all of it goes to the module instance itself. With every cell written as
one continuous assignment in a module of its own, a K-best expander of 39,624 cells,
compiled alone in Icarus outside ``make``, took 449 MB to compile and 151 MB to run, against 428 MB and 156 MB with the flow's models.
``make gate-x`` therefore simulates the flow's cells without their module instances.
``dv/tests/gate/primitive_netlist.py`` writes a copy of the netlist into the build folder
in which each instance of a one-output combinational cell is one UDP, and each flop, latch
and clock gate is its own UDPs and gates inlined, without the nets of the timing checks.
The script writes the UDPs from the flow's Verilog at run time, so nothing taken from the
PDK is kept in the repository:

- The table of a combinational cell is its gate network in the flow's model evaluated over
  0, 1 and X on every input, with the rows whose output is X left out, so the UDP gives X
  exactly where the flow's model does. A Z input is taken as X by both.
- A sequential cell keeps the flow's UDPs (``altos_dff``, ``altos_latch`` and their error
  detectors). Their notifier input never changes without timing checks and stays X, so each
  is given a variant without that input. The variant keeps only the table rows that accept
  an X there.

Before the netlist is compiled, a generated testbench compares every cell type in the
netlist with the flow's model and fails on any difference. It applies every combination of
0, 1, X and Z to the inputs of a combinational cell, and 20,000 random steps of the four
values to each input of a sequential one, clock included. It caught both faults planted in
copies of its inputs: an AOI21 row giving 0 for inputs 1, X and 0, where the flow's model
gives X, and a flop written as ``always @(posedge CLK) Q <= D``.

``GATE_X_MODELS="flow primitive"`` runs the netlist under both sets of cells and fails
unless the two traces are equal. With ``GATE_RESET_CYCLES=0`` the testbench never asserts
``rst_n``, so the run fails, and the traces show where each set of cells carries X through
a design that was never reset. Both sets of cells gave equal traces on the DMA and RE issue
netlists, with one reset edge (every control output known) and with none (2,212 and 603
unknown control values).

Peak resident memory, measured by ``make gate-x GATE_X_MODELS="flow primitive"``:

===================== ========= ============= ============== =========
Netlist               Cells     Cell models   ``iverilog``   ``vvp``
===================== ========= ============= ============== =========
``pmd_dma_syn``       52,275    flow          579 MB         184 MB
``pmd_dma_syn``       52,275    primitive     183 MB         56 MB
``pmd_re_issue_syn``  6,895     flow          101 MB         35 MB
``pmd_re_issue_syn``  6,895     primitive     34 MB          15 MB
===================== ========= ============= ============== =========

The cost of one more cell was measured on leaf units cut from a handset netlist and
compiled and run alone in Icarus, outside ``make`` and with no recorded command, from 40,000 to 160,000 cells with the flow's models and from 160,000 to
600,000 with the primitive netlist. It is 10.2 kB in the compile and 3.7 kB in the run
with the flow's models, and 2.7 kB and 0.72 kB with the primitive netlist. A cut of 1.0
million cells took 2.76 GB to compile and 0.74 GB to run as a primitive netlist. At these
rates a handset netlist of 2.39 million cells needs about 6.6 GB to compile and 1.8 GB to
run as a primitive netlist, against about 24 GB and 9 GB with the flow's models. The
Icarus options do not cut the memory. ``-gno-specify`` is already the default, and
``-gspecify`` doubled the memory of both steps on the DMA netlist with the flow's models.
``-gno-assertions`` and ``vvp -n`` changed nothing.

What the gate-level runs do not cover: timing (the runs have no delays and no SDF), the
netlist after placement and routing, the bound checkers and cover points, the cases
listed above that read internal signals, traffic other than the cases named, and an X
reaching a control output later than 8 cycles after the last access. In a block build,
the nets between blocks are passed through the wrappers' DPI calls rather than
simulated as wires. The reset-from-X
runs check the control outputs only, and an X held in a data path is not reported until
it reaches one. Neither set of cell models runs the timing checks of the flow's models,
because Icarus leaves them out unless ``-gspecify`` is given. The cell check drives one
cell at a time, so the order of events between cells in one time step is compared only
through the traces of whole netlists. Results and measured limits are in the results document (Gate-level
runs).
