Microarchitecture
=================

The core (``pmd_core``) is shared by both builds and is wired from units that talk over
SystemVerilog interfaces. Work runs at two rates. The group path (ingest, QRD, selector,
R inversion) handles one channel matrix per resource-block group, and the RE path (RE
issue, matrix-vector engine, one of the two detectors, packer) handles one received
vector per RE interval. This page gives what you need to read the RTL: how the units
hand work on, their latencies, and the rules that keep the RE path free of backpressure.

Units
-----

=================== ============================= ============================================
Module              Files                         Role
=================== ============================= ============================================
``pmd_regs``        ``pmd_regs.sv``               APB4 registers, tables, faults, interrupt
``pmd_job_queue``   ``pmd_job_queue.sv``,         Descriptor slots, validation, job start,
                    ``pmd_desc_check.sv``         in-order completion records
``pmd_ingest``      ``pmd_ingest*.sv``,           Packet matching, shared exponent, scaling,
                    ``pmd_normalize.sv``          context allocation, RE buffer writes
``pmd_re_issue``    ``pmd_re_issue.sv``           RE buffer reads, y scaling, tags, credits
``pmd_qrd``         ``pmd_qrd*.sv``,              Sorted MMSE-extended QRD on CORDIC lanes
                    ``pmd_cordic.sv``
``pmd_select``      ``pmd_select.sv``             Spread and margin metrics, threshold look-up
``pmd_rinv``        ``pmd_rinv*.sv``,             R inverse, LMMSE filter, bias and scales,
                    ``pmd_recip.sv``              K-best tree matrix and scale
``pmd_mve``         ``pmd_mve.sv``                F y per RE for both detectors
``pmd_lmmse_llr``   ``pmd_lmmse_llr.sv``          Per-axis max-log LLRs from the estimate
``pmd_kbest``       ``pmd_kbest*.sv``             One stage per real level, insertion merge
``pmd_list_llr``    ``pmd_list_llr.sv``           Max-log LLRs over the final list
``pmd_pack``        ``pmd_pack*.sv``              Reorder buffer, gain, clip, beats, status
=================== ============================= ============================================

RAMs are instantiated through ``pmd_ram_sp`` and ``pmd_ram_1r1w`` and the K-best clock
gate through ``pmd_clock_gate``.

Storage
-------

A RAM wrapper of 4,096 bits or fewer keeps its array in flops. A larger one is built from
ASAP7 memory macros, ``pmd_ram_sp`` from the one-port fakeram7 and fakeram macros and
``pmd_ram_1r1w`` from the 1R1W fakeregfile macros. The wrapper takes the macro that leaves
the fewest bits unused, then the one that needs the fewest tiles, and tiles it in depth
and width (``pmd_ram_sp_tile``, ``pmd_ram_1r1w_tile``). The bits of a word above the
wrapper width are left unconnected.

Both mappings behave the same at the wrapper ports. Read data appears in the cycle after
the read and holds until the next read. A read of the word being written in the same
cycle returns the old word, and a write through ``pmd_ram_sp`` returns the old word too.
The Liberty views of the macros do not define these cases, so the simulation models in
``dv/macros`` follow the flop mapping. If you use macros that behave otherwise, check
that no user reads a word in the cycle it is written.

The models are for simulation only. ``make lint`` reads them, ``make elab`` takes the
macros as black boxes from their ports, and synthesis takes them from the Liberty views
that ``syn/config.mk`` lists in ``ADDITIONAL_LIBS`` and ``ADDITIONAL_LEFS``, with a
placement halo of 2 um.

The table lists the buffers and the context-indexed copies, with the size of one
instance in the handset build and the macros of one instance in each build. Pipeline
registers, queues and sorter state are not in it. The CPE column applies the same choice
to the CPE parameters, because no CPE top is built yet.

======================= ========= ================== ====================== ======================= ==========================
Array                   Instances Words x bits       Handset                CPE                     Reason
                                  (bits)
======================= ========= ================== ====================== ======================= ==========================
RE buffer bank          2 / 4     512 x 64 (32,768)  4 x fakeregfile 128x64 4 x fakeregfile 128x64  Ingest writes while the RE
(``pmd_re_issue``)                                                                                  issue reads
Reorder buffer          1         64 x 202 (12,928)  10 x fakeregfile 32x46 18 x fakeregfile 32x46  Converters write while the
(``pmd_pack``)                                                                                      drain reads
QRD row store           4 / 8     16 x 290 (4,640)   7 x fakeregfile 32x46  13 x fakeregfile 32x46  One row per group slot and
(``pmd_qrd_step``)                                                                                  step
QRD handover buffer     12 / 56   32 x 42 (1,344)    flops                  flops                   4,096 bits or fewer
(``pmd_qrd_step``)
MVE filter store        1         128 x 144 (18,432) 16 x fakeregfile 32x46 10 x fakeregfile 128x64 One row of F per context
(``pmd_mve``)                                                                                       and layer
K-best row store of     2         32 x 159 (5,088)   4 x fakeregfile 32x46  7 x fakeregfile 32x46   One copy per real level,
layer 0 (``pmd_kbest``)                                                                             read once per RE
K-best row stores of    2 per     32 x 127, 95, 63   flops                  layers 1 to 4: 6, 5, 5, Entries left of the
layers 1 and up         layer     (4,064 or fewer)                          4 x fakeregfile 32x46,  diagonal are not kept
                                                                            then flops
LMMSE group store       1         32 x 220 (7,040)   5 x fakeregfile 32x46  9 x fakeregfile 32x46   Read once per RE
(``pmd_lmmse_llr``)
List LLR label store    1         32 x 80 (2,560)    flops                  flops                   4,096 bits or fewer
(``pmd_list_llr``)
Packer group fields     1         32 x 102 (3,264)   flops                  flops                   4,096 bits or fewer, read
(``pmd_pack``)                                                                                      at several contexts in one
                                                                                                    cycle
RE issue context copy   1         32 x 42 (1,344)    flops                  flops                   4,096 bits or fewer,
(``pmd_re_issue``)                                                                                  control state
======================= ========= ================== ====================== ======================= ==========================

The netlist that ``make elab`` writes for ``pmd_top_hs`` holds 75 macros: 8 in the RE
buffer, 10 in the reorder buffer, 28 in the QRD, 16 in the MVE, 8 in the K-best levels
and 5 in the LMMSE LLR unit.

The K-best, list LLR and LMMSE LLR context stores are read one cycle ahead of use, so
the registered read of the wrapper adds no latency. A K-best level reads its row when the level above pops the header of
the next RE (``next_hdr_valid``, ``next_ctx``), and the root level reads on acceptance.
The last level passes the same look-ahead to the list LLR unit on ``pmd_kbest_list_if``.
The LMMSE LLR unit reads the group word when it accepts an RE, and carries each layer's
scale and shift and the group's labels down its pipeline with the layer. A store word
holds until its next read, which can come only after the last use of the word, because
a level takes one header at a time and the LMMSE unit one RE per layer walk. A context
is written only by its broadcasts, before any of its REs is issued, so a read never meets
a write of the same context.

Group contexts
--------------

Every group takes a context from a circular set of 32, in ingest order, and gives it back
in the same order when its status beat has left the packer. MALFORMED groups take one too,
so that order is kept, but they get no QRD, no parameters and no REs. Two broadcasts fill
each RE-path unit's own context-indexed copy: ``pmd_grp_info_if`` from ingest at
allocation, and ``pmd_grp_param_if`` from R inversion when the group's parameters are
ready. No RE-path unit reads a live register, so a detector change between groups and
output backpressure cost no throughput and cannot mix parameters (DR1).

The number of contexts covers the group-path latency at the minimum group period. In the
handset the QRD alone holds ten 48-cycle periods, so eight contexts were too few.

Abort of a running job
----------------------

The job queue keeps one aborted bit per slot and sends it on ``pmd_abort_if`` to the RE
issue and the packer, which compare it with the slot of each context. The bit is held until
the slot takes a new descriptor, so a group that is allocated after the abort, from the
normalizer, is caught as well. Ingest gets the abort as a pulse on ``pmd_job_if``.

The RE issue stops at the first context of the aborted job and skips its remaining REs in
the RE buffer. It waits for the group's parameters before it lets the context go, because a
parameter broadcast that arrived after the context had been freed would overwrite the copy
of the group that takes the context next. For every context it reports the number of REs
issued, and the packer reads and drops exactly that many reorder-buffer entries of an
aborted group, so the read sequence and the credits stay in step.

A job whose input ingest ended early has no group with its last index. Ingest raises done
with ``done_cut`` once the normalizer is idle, so every group it read holds a context by
then, and the job queue finishes the job when the packer reports that its slot holds no
context.

Latencies and intervals
-----------------------

Cycle counts below were measured by the unit tests named in the last column.

=================== =============== =============== ====================================
Unit                Handset         CPE             Test
=================== =============== =============== ====================================
QRD interval        40 cycles       144 cycles      ``test_qrd.py``, back_to_back_interval
QRD latency         462 cycles      1,543 cycles    ``test_qrd.py``
R inversion         31 / 75 to 78   154 / 273 to    ``test_rinv.py``
(interval/latency)                  280
Reciprocal          10 cycles       10 cycles       ``test_recip.py``
MVE                 12 cycles       17 cycles       ``test_mve.py``
K-best level        18 (K<=8),      18, 26          ``test_kbest.py``
                    26 (K>8)
K-best RE to LLR    158 / 230       306 / 442       ``test_kbest.py``
=================== =============== =============== ====================================

RE path rules
-------------

There is no backpressure inside the RE path. The RE issue enforces every rule that the
units behind it rely on:

* One RE per RE interval (4 cycles handset, 8 CPE), or two intervals for a K-best group
  with K above 8.
* Fewer REs issued and not yet drained than the 64 reorder-buffer entries.
* No RE of a group before its parameters have been broadcast.
* After an RE of a K-best group with K above 8, no RE of a K-best group with K of 8 or
  less for ``52 NT_MAX + 18`` cycles, so that the tree is empty before the faster class
  enters it (DR2). Within a class, and from the fast class to the slow one, the interval
  alone keeps every sorter engine free, because a level's latency is fixed by the class
  and the n-th K-best RE always uses engine n modulo the engine count.

R inversion keeps its broadcasts at least NT_MAX cycles apart, because the MVE writes one
row of F per cycle into its context store.

K-best search
-------------

Each real level expands its parents (two per cycle in the handset, one in the CPE),
cancels the interference of decided symbols with shifts and adds, orders each parent's
children in Schnorr-Euchner order by exact compares, and forms child PEDs with one
multiply per stage. Survivors are chosen by insertion-merge engines, four per level in
the handset and two in the CPE, each taking 2K cycles per RE. Levels with K or fewer
candidates, zero-energy layers and levels above the job's layers go through the same
engines with the PED left out of the key, so their latency equals that of a sorting level.

The K-best levels and the list LLR unit run on a gated clock. The gate opens when the RE
issue sends a K-best RE, for every broadcast (to update the context copies), and while
either unit holds work, and CTRL.KBEST_CLK_FORCE or reset holds it open.
