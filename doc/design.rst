Microarchitecture
=================

The core (``pmd_core``) is shared by both builds and is wired from units that talk over
SystemVerilog interfaces. Work runs at two rates. The group path (ingest, QRD, selector,
R inversion) handles one channel matrix per resource-block group, and the RE path (RE
issue, matrix-vector engine, one of the two detectors, packer) handles one received
vector per RE interval.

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
``pmd_kbest``       ``pmd_kbest.sv``,             One stage per real level, insertion merge
                    ``pmd_kbest_level.sv``,
                    ``pmd_kbest_expand.sv``,
                    ``pmd_kbest_sorter.sv``
``pmd_kbest_gate``  ``pmd_kbest_gate.sv``         Enable of the K-best clock gate
``pmd_list_llr``    ``pmd_list_llr.sv``           Max-log LLRs over the final list
``pmd_pack``        ``pmd_pack*.sv``              Reorder buffer, gain, clip, beats, status
=================== ============================= ============================================

RAMs are instantiated through ``pmd_ram_1r1w`` and the K-best clock gate through
``pmd_clock_gate``. The one-port wrapper ``pmd_ram_sp`` is tested but not used.

Core ports
----------

Both tops instantiate ``pmd_core`` with the same ports. The CPE top places ``pmd_dma``
between the core and the AXI4 master, and the handset top wires the core to its streams.
The master's pins are mapped onto ``pmd_axi_if`` by ``pmd_axi_write_port`` and
``pmd_axi_read_port``, which the DMA unit testbenches use as well.

================ ==================== ==================================================
Port             Interface            Use
================ ==================== ==================================================
``ch``, ``re``   ``pmd_axis_if``      Channel and RE packets. ``tuser`` marks a read error
                                      on a packet's ``tlast`` beat (tied low in the handset)
``llr``          ``pmd_axis_if``      LLR and status beats. ``tuser`` is an ``llr_user_t``
                                      with the status marker, slot and group index (slot
                                      and group index zero in the handset)
``job``          ``pmd_job_if``       Job start and abort, seen by the DMA as a monitor
``flush``        ``pmd_flush_if``     ``busy`` while the DMA drains an aborted job (tied
                                      low in the handset), and from ingest ``re_room``,
                                      the free slots of the RE buffer, and
                                      ``channels_held``, the groups held ahead of the
                                      QRD (both unused in the handset)
``group_status`` ``pmd_status_if``    One pulse per status beat that leaves the packer
``retired``      ``pmd_status_if``    One pulse per group whose status has left the block
``ring``         ``pmd_ring_if``      Ring registers and the ring descriptor submit
``fault_dma``    ``pmd_fault_if``     DMA faults towards the capture register
================ ==================== ==================================================

The packer drives ``group_status``, and the job queue and the statistics counters take
``retired``. In the handset one ``pmd_status_if`` instance is connected to both ports, so
a group is retired in the cycle after its status beat handshake. In the CPE the DMA
write engine takes ``group_status`` and drives ``retired`` once the group's status block
is in memory. It must hold ``pending[slot]`` high from the cycle of a group's
``group_status`` pulse until its ``retired`` pulse, because the packer frees the context
in that first cycle and the job queue treats a pending slot as one that still holds a
context. The CPE job queue also remembers that a job's last status beat has been offered,
so an abort that arrives after the beat has left the core but before its ``retired`` pulse
is too late, however long the status block write takes. The handset job queue needs no
such record, because its ``retired`` pulse comes in the cycle after the handshake.

A group whose channel or RE packet carries the read error mark is handled like a
MALFORMED group on the RE path: its REs are rolled back out of the RE buffer, it takes a
context without a QRD, and the RE issue skips it. Ingest raises ``bus_error`` with
``malformed`` on ``pmd_grp_info_if``, and the packer then writes zero LLRs and a status
beat with code BUS_ERROR. The mark wins over a packet fault of the same group.

The register file enters a ring descriptor through the same submit path as JOB_SUBMIT. It
does so only in a cycle with a free slot and without an APB JOB_SUBMIT or ABORT write, and
not in the cycle in which the job queue judges an abort. The job queue therefore never
sees a submit and an abort together, and its fault event stays one per cycle.

Storage
-------

A RAM wrapper of 4,096 bits or fewer keeps its array in flops. A larger one is built from
ASAP7 memory macros, ``pmd_ram_sp`` from the one-port fakeram7 and fakeram macros and
``pmd_ram_1r1w`` from the 1R1W fakeregfile macros. The wrapper takes the macro that leaves
the fewest bits unused, then the one that needs the fewest tiles, and tiles it in depth
and width (``pmd_ram_sp_tile``, ``pmd_ram_1r1w_tile``). Both wrappers include this choice
from ``rtl/pmd_ram_macro.svh`` and apply it to their own macro tables, so a tool that
reads the wrappers needs ``rtl/`` on its include path (the file lists give it). The bits
of a word above the wrapper width are left unconnected.

``pmd_ram_1r1w`` and ``pmd_ram_sp`` drive every macro input from a latch that is open
while the clock is low, so a macro input changes only after the falling edge and never
inside the macro's hold window after the rising edge (Timing). The latches are transparent
through the low phase, so the ports behave as without them, and behind the K-best clock
gate they stay open while the gated clock is held low. ``make elab`` allows only these
latches, each of which drives a ``latched_`` signal of a RAM wrapper, and the clock gate's
latch.

Both mappings behave the same at the wrapper ports. Read data appears in the cycle after
the read and holds until the next read, and the units rely on that hold (``pmd_lmmse_llr``
reads one store word for several layers, and the packer's drain holds a read word until it
is taken). The simulation models in ``dv/macros`` and the flop mapping hold the data, but
the Liberty views of the macros do not state it, so the macros that are finally used must
be checked for it. A read of the word being written in the same cycle returns the old
word, and a write through ``pmd_ram_sp`` returns the old word too. The Liberty views do not
define these cases either, so the models follow the flop mapping, and no user may rely on
them. Out of reset, a unit
must never read a word of a ``pmd_ram_1r1w`` in the cycle in which it writes that word,
and the RAM checker (``pmd_ram_checker``) fails a simulation that does. At the first reset
edge the enables still come from flops that hold their power-up values, so a RAM may then
read the word it writes, and it may also write a word at a random address. The read is
harmless, because every valid behind the RAM is reset at the same edge, so its data are
discarded, and the write is harmless, because no RAM holds a word that is read before it
is written after reset. No unit instantiates ``pmd_ram_sp``.

The models are for simulation only. ``make lint`` reads them, ``make elab`` takes the
macros as black boxes from their ports, and synthesis takes them from the Liberty views
that ``syn/config.mk`` lists in ``ADDITIONAL_LIBS`` and ``ADDITIONAL_LEFS``, with a
placement halo of 2 um.

The table lists the buffers and the context-indexed copies, with the size of one
instance in the handset build and the macros of one instance in each build. Pipeline
registers, queues and sorter state are not in it. The CPE column applies the same choice
to the CPE parameters.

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
K-best row store of     1         32 x 159 (5,088)   4 x fakeregfile 32x46  7 x fakeregfile 32x46   One copy per layer, read
layer 0 (``pmd_kbest``)                                                                             once per RE
K-best row stores of    1 per     32 x 127, 95, 63   flops                  layers 1 to 4: 6, 5, 5, Entries left of the
layers 1 and up         layer     (4,064 or fewer)                          4 x fakeregfile 32x46,  diagonal are not kept
                                                                            then flops
LMMSE group store       1         32 x 206 (6,592)   5 x fakeregfile 32x46  9 x fakeregfile 32x46   Read once per RE
(``pmd_lmmse_llr``)
List LLR label store    1         32 x 80 (2,560)    flops                  flops                   4,096 bits or fewer
(``pmd_list_llr``)
Packer group fields     1         32 x 96 (3,072)    flops                  flops                   4,096 bits or fewer, read
(``pmd_pack``)                                                                                      at several contexts in one
                                                                                                    cycle
RE issue context copy   1         32 x 24 (768)      flops                  flops                   4,096 bits or fewer,
(``pmd_re_issue``)                                                                                  control state
======================= ========= ================== ====================== ======================= ==========================

A layer's row store belongs to the first of its two levels, the level of the imaginary
part. That level queues the row with the RE's header and registers it when it pops the
header, so the level of the real part captures the row with its first parent, as it would
from a store of its own. The queue and the register cost far fewer bits than a second
store because the queue holds only the REs inside the level.

The netlist that ``make elab`` writes for ``pmd_top_hs`` holds 71 macros: 8 in the RE
buffer, 10 in the reorder buffer, 28 in the QRD, 16 in the MVE, 4 in the K-best levels
and 5 in the LMMSE LLR unit.

The K-best, list LLR and LMMSE LLR context stores are read one cycle ahead of use, so
the registered read of the wrapper adds no latency. The first level of a layer reads its
row when the level above pops the header of the next RE (``next_hdr_valid``,
``next_ctx``), and the root level reads on acceptance. The last level passes the same
look-ahead to the list LLR unit on ``pmd_kbest_list_if``. The LMMSE LLR unit reads the
group word when it accepts an RE, and carries each layer's scale and shift and the group's
labels down its pipeline with the layer. A store word holds until its next read, which can
come only after the last use of the word, because a level takes one header at a time and
the LMMSE unit one RE per layer walk. A context is written only by its broadcasts, before
any of its REs is issued and after the last of them has left, so a read never meets a
write of the same context. This also keeps the row that the first level of a layer reads
valid until the second level takes it.

No RAM holds control state. Every word of a ``pmd_ram_1r1w`` is the data of a group or an
RE, and after reset it is written before it is read. The valid bits, ready bits, pointers
and counters that decide when a word is read are reset flops of the unit, as the table
shows for every instance in ``rtl/``.

================== ==================== ======================== ======================================
Unit               Instance             Holds                    Read only after
================== ==================== ======================== ======================================
``pmd_dma_stream`` ``u_buffer``, one    Read data beats of the   The write pointer has passed the read
                   per stream           group bursts             pointer
``pmd_dma_write``  ``u_buffer_ram``     Pairs of LLR beats       The words of a burst are written and
                                                                 its address is taken (pointers and
                                                                 queue counts)
``pmd_qrd_step``   ``u_rows``           A row of R and Q1^H with The group's last row is written
                                        the pivot, by group slot (complete count, ``output_read``)
``pmd_qrd_step``   ``u_buffer``, one    Column entries handed to The step's fetch sequence of that
                   per row              the next step            group has started
``pmd_re_issue``   ``u_bank``, one per  Received samples         The group holds a context and its
                   beat                                          parameters (``held``, ``ready``)
``pmd_mve``        ``u_filter_store``   Rows of F by context     An RE of the context is issued
``pmd_kbest``      ``u_row_store``, one R row and squared pivot  A header of the context leaves the
                   per layer            by context               level above
``pmd_list_llr``   ``u_label_store``    Scale, shift and labels  A header of the context leaves the
                                        by context               last level
``pmd_lmmse_llr``  ``u_group_store``    Scales, bias and labels  An RE of the context is accepted
                                        by context
``pmd_pack``       ``u_rob``            LLR bytes and saturation The entry's ready bit is set
                                        counts of an RE          (``rob_ready``)
================== ==================== ======================== ======================================

Group contexts
--------------

Every group takes a context from a circular set of 32, in ingest order, and gives it back
in the same order when its status beat has left the packer. MALFORMED groups take one too,
so that order is kept, but they get no QRD, no parameters and no REs. Two broadcasts fill
the context-indexed copies of the RE-path units. ``pmd_grp_info_if`` comes from ingest at
allocation and is kept by the RE issue, the K-best unit and the packer.
``pmd_grp_param_if`` comes from R inversion when the group's parameters are ready and is
kept by every RE-path unit. No RE-path unit reads a live register, so a detector change
between groups and output backpressure cost no throughput and cannot mix parameters (DR1).
Only the RE issue keeps the layer count and modulation of a group. It copies them into the
tag of every RE (``re_tag_t``), and the detectors and the packer read them from the tag.

The number of contexts covers the group-path latency at the minimum group period. In the
handset the QRD alone holds ten 48-cycle periods, so eight contexts were too few.

Flag faults
-----------

The normalizer raises SIGMA_ZERO, ZERO_LAYER and both INPUT_SAT events of a group before
the group waits for a context, so a slow packer cannot delay them. Whether a received
sample overflows in the RE issue is known once the exponent is, because a component v
overflows the shift s exactly when v, or ~v for a negative v, reaches 2^(Y_W - 1 - s).
Ingest ORs those magnitudes over the RE payload of the group, and the normalizer compares
the result with the group's shift. The RE issue still counts the overflowed components in
each RE's tag for the status word, but it raises no fault.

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
context and no status of the slot is pending.

In the CPE the input of the aborted job does not stop at once, because the DMA completes
the packets it has begun. While ingest is ending the job and ``busy`` is high on
``pmd_flush_if``, it pops every beat of both input buffers without classifying it, and
after ``busy`` falls it goes on until both buffers are empty. Only then does it raise done
and take the next job, so no beat of the aborted job can be matched against a later job
that reuses its ID. The handset ingest has no flush logic, and the job ends as soon as the
normalizer is idle, leaving any later packets of the job to the stray rules.

Latencies and intervals
-----------------------

Cycle counts below were measured by ``make test``, in the unit tests named in the last
column.

=================== =============== =============== ====================================
Unit                Handset         CPE             Test
=================== =============== =============== ====================================
QRD interval        40 cycles       144 cycles      ``test_qrd.py``, back_to_back_interval
QRD latency         463 cycles      1,544 cycles    ``test_qrd.py``
R inversion         32 / 75 to 78   155 / 273 to    ``test_rinv.py``
(interval/latency)                  280
Reciprocal          10 cycles       10 cycles       ``test_recip.py``
MVE                 12 cycles       17 cycles       ``test_mve.py``
K-best level        18 (K<=8),      18, 26          ``test_kbest.py``
                    26 (K>8)
K-best RE to LLR    160 / 232       308 / 444       ``test_kbest.py``
=================== =============== =============== ====================================

Every group-rate stage from the QRD output to the R inversion's filter stage takes a group
only into an empty register, and its ready is its own empty flag. These stages are the
QRD's output register, the selector's metric and output registers, and the prep, inverse
and filter stages of the R inversion. No ready passes through a stage, so the capture
enables of the selector and the R inversion each depend on the flags of two neighboring
stages only (AR4). The read enable of the QRD's row-store macros (104 in the CPE) is a
flop, set a cycle ahead from the count of complete groups and the empty flag of the
output register. A handover waits one cycle more when the next stage was full, and a
stage passes at most one group every two cycles (the QRD's output register one every
three), far faster than the group period. The QRD's input ready comes from its
own interval counter and slot count, and the normalizer's from its own state, so the
ingest and normalizer handovers already follow the same rule.

Capture of a singular channel
-----------------------------

Each QRD column step flags its row when the row's diagonal element of R is below the rank
threshold, and ``pmd_qrd`` raises RANK_DEFICIENT in the cycle after the step of the last
layer writes the group's last row, whichever row was flagged. The rank decision therefore
comes a fixed time after the QRD input handshake, 2 cycles less than the QRD latency above.
The interface specification (Faults) allows 2,000 cycles from the last beat of the group's
input, normally a beat of its RE packet, because ingest closes a group, and the normalizer
takes it, only after that packet. The capture latency is the sum of four terms:

* the channel wait, which the complete group spends behind other groups on its way to the
  QRD;
* ingest and the normalizer, which take the rest of the group's input, close the group and
  offer the scaled channel to the QRD;
* the QRD up to the rank decision;
* the capture, from the QRD's fault to the FAULT interrupt.

=========================== ============== ============== ==================================
Term                        Handset        CPE            Points
=========================== ============== ============== ==================================
Channel wait                Up to 157      Up to 166      Later groups
Ingest and normalizer       11             26 to 114      Singular first group
QRD to the rank decision    461            1,542          Every point
Capture                     1              1              Every point
Worst total                 630            1,775          Worst point
=========================== ============== ============== ==================================

The worst totals were measured at the points below, each a K-best job with sigma 1. The
second row of each build gives the worst from the channel's last beat, which the
specification does not bound.

======= ======================= ======== ====================================================
Build   Start                   Worst    Point
======= ======================= ======== ====================================================
Handset Last beat of the        630      1-RB groups, K 9 to 16, 2 to 4 layers, every
        group's input                    position run from the 45th group of a job on
Handset Channel's last beat     847      4-RB groups, K 9 to 16, 2 layers, every position
                                         run from the 17th group on
CPE     Last beat of the        1,775    2-RB groups, 2 layers, read latency 0, every K,
        group's reads                    from the fourth group on (the last of 32 at K up
                                         to 8 only)
CPE     Channel's last beat     2,175    4-RB groups, 8 layers, K=16, read latency 512, the
                                         last of 32 groups. At read latency 128 or less the
                                         worst is 1,857, with 4-RB groups, 5 layers, K 8
                                         and 16, read latency 0, the third of five groups
======= ======================= ======== ====================================================

The figures were measured by ``make rank-sweep RANK_BUILD=hs`` and ``make rank-sweep
RANK_BUILD=cpe`` over the points that the verification document lists (Capture sweep of a
singular channel). These points are a small part of the cross of group sizes, K,
modulations, read latencies, layer counts and positions, so each worst figure is the
highest found at them, not a bound. Every point's latency is split at the QRD input
handshake and the QRD's fault, read from the QRD checker. Ingest and normalizer is the time
from the group's last beat to the QRD input of a group that waits for nothing, such as a
singular first group, and the channel wait of a later group is the rest of that time.
Neither the modulation nor K within its rate class (1 to 8, 9 to 16) changed any figure.
``make test`` measures the worst totals again in
``test_top_hs[fault_capture_rank_deficient_worst]`` (the last of 48 groups of 1 RB, 2
layers, K=16) and ``test_top_cpe[fault_capture_rank_deficient_worst]`` (the last of four
groups of 2 RBs, 2 layers, K=16, read latency 0).

In the CPE the ingest and normalizer term is mostly the time that ingest takes to read the
group's buffered beats out of the DMA's streams after the last R handshake. It grows with
the group size and is longest at short read latencies, where the REs arrive fastest (114
cycles at 4 RBs and read latency 0 or 8). Measured from the channel's last beat, the
figures also hold the time that the group's REs take to arrive after the channel, which the
block does not control. At 3 and 4 RBs an RE packet is larger than the RE stream buffer, so
the rest of it is read a round trip after the channel, and that time grows with the read
latency (598 cycles at 4 RBs and read latency 512). From the group's last beat it does not
grow: at K=16 and 8 layers, 3-RB and 4-RB groups measure 1,566 to 1,579 cycles at read
latencies 192 to 512, and 2-RB groups 1,585 to 1,609. In the handset the RE packet enters
at the RE path's rate once the RE buffer is full, up to 368 cycles after the channel with
4-RB groups at K above 8, and that time is also before the group's last beat. Both tops'
``fault_capture_rank_deficient_re_held`` hold the singular group's REs back for 6,000
cycles after the channel, and the capture still comes 473 (handset) and 1,657 (CPE) cycles
after the group's last beat. Random stalls of 30 % on the read channels or the input
streams leave the worst totals unchanged or lower (verification document, Capture sweep of
a singular channel).

In the CPE a channel is read only while fewer than two channels are on their way to the QRD
(CPE DMA read side), so a group waits at most for the group ahead of it and for the QRD's
next interval. The wait is longest when the read is shortest. The worst, 166 cycles, is with
2-RB groups, 2 layers and read latency 0, from the fourth group of a job on while the QRD is
the slowest stage, and at K above 8 only until the RE buffer fills and the RE buffer hold
delays the read instead.

The handset has no such pacing. Ingest takes a group's channel packet as soon as the
normalizer has released its channel bank, and the group moves on only after its RE packet,
so with groups of 2 RBs or more the wait for the RE path comes before the group's last
beat, and a complete group waits 6 cycles at most. With 1-RB groups the 32 group contexts
fill before the 512-RE buffer does, so a complete group can wait after its last beat. The
worst wait, 157 cycles, is with 1-RB groups at K above 8, where the RE path takes a group
every 96 cycles.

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

The broadcast on ``pmd_grp_param_if`` is launched from flops. R inversion loads ``valid``,
which opens the K-best clock gate, and one ``store`` bit for each unit that keeps the
parameters (RE issue, MVE, LMMSE LLR, K-best, list LLR and packer) in the same cycle. Each
unit writes its context copy with its own bit only, so no net enables the stores of two
units, and the copies cost no cycle. The store flops carry the keep attribute, because
synthesis would otherwise merge them into one. The RE issue marks a context ready with its
own bit as well, so no RE of a group reaches a unit before that unit holds the group's
parameters. The fields of a broadcast hold in the cycle of ``valid`` and in the cycle
after it, because the filter stage takes its next group only once it is empty again, and
``a_fields_held`` in ``pmd_rinv_checker`` fails if a field changes in that cycle. A store
bit of a unit on the free-running clock can therefore be registered once more on its way
to the unit. The bits of the K-best and list LLR units must not be, because the K-best
clock gate is open for a K-best broadcast only in the cycle of ``valid`` and may close
in the cycle after it.

K-best search
-------------

Each real level expands its parents (two per cycle in the handset, one in the CPE),
cancels the interference of decided symbols with shifts and adds, orders each parent's
children in Schnorr-Euchner order by exact compares, and forms child PEDs with one
multiply per stage. Survivors are chosen by insertion-merge engines, four per level in
the handset and two in the CPE, each taking 2K cycles per RE. Levels with K or fewer
candidates, zero-energy layers and levels above the job's layers go through the same
engines with the PED left out of the key, so their latency equals that of a sorting level.

The list LLR unit keeps the smallest PED per bit value in each lane as the last level's
list passes. It then scales the RE's LLRs one chunk per cycle, a quarter of them in the
handset and an eighth in the CPE, through four stages:

#. Chunk select and PED difference
#. Multiply by the layer-0 scale, with the decode of the shift and its rounding bit
#. Rounding add
#. Shift, saturation to the internal LLR word and placement in the output register

Each stage holds at most one multiply or one wide add, as in the last stages of the LMMSE
LLR unit. The first stage takes the RE's tag, scale and shift along with the chunk,
because the minima and settings of the next RE are loaded at the RE-interval boundary
while the last chunks of the previous RE are still in the later stages.

Clock gate
~~~~~~~~~~

The K-best levels and the list LLR unit run on a gated clock (``kbest_clk``). The enable of
the gate is a flop of the free-running domain in ``pmd_kbest_gate``, so no signal of the
gated domain and no decode of another unit's state reaches the gate. The gate passes the
clock edge that ends a cycle in which the enable is high. The enable is high in every cycle
in which one of two counts is non-zero, and in the cycle after an information broadcast
(``info.valid`` from the normalizer).

=========================== ============================== ================================
Count                       Incremented when               Decremented when
=========================== ============================== ================================
K-best REs in flight        RE issue sends a K-best RE     List LLR output beat
K-best groups waiting for   R inversion takes a K-best     Parameter broadcast of a K-best
their parameters            group                          group
=========================== ============================== ================================

The gate therefore opens in the cycle after the RE issue sends the first K-best RE, which
is the MVE latency less one cycle (11 cycles in the handset and 16 in the CPE) before the
RE reaches the first level. The enable falls in the cycle after the last of these beats:
the list LLR output beat of the last RE in flight, the parameter broadcast of the last
K-best group waiting, or the cycle of ``kbest_info``, which is the cycle after the
information broadcast. The edge that clears the list LLR unit's output
valid is the last edge that passes.

The information broadcast reaches the K-best unit one cycle late, through a register of
the fields that it reads (``kbest_info``: valid, context, K and zero-layer mask), because
the enable takes that cycle to open. The list LLR unit takes no information broadcast,
because the RE tag carries the layer count and modulation. A K-best group is counted from
the R inversion's input handshake, the R inversion latency ahead of its parameter
broadcast, so the gate also runs while a K-best group is inside the R inversion. Parameter
broadcasts of LMMSE groups do not open the gate, and the K-best copies of such a context
are never read, because only REs of K-best groups enter the tree.

CTRL.KBEST_CLK_FORCE and reset hold the gate open through its force input, so every gated
flop sees reset, and nothing else drives that input. The enable itself is low in reset.
``pmd_kbest_gate_checker`` asserts these rules: the force input is high exactly in reset
and while KBEST_CLK_FORCE is set, the enable is high in the cycle after a K-best RE is issued and for the MVE
latency less one before it reaches the tree, high for every information broadcast, K-best
parameter broadcast and list LLR beat, and falls only after one of them. No valid of the
gated domain is high and no RE is inside either unit while the gate is closed.

Reset
-----

The ``rst_n`` port reaches the synchronous resets of flops and, apart from them, only the
terms in the table. Each of these must hold in the first reset cycle, before any flop has
taken its reset value, so it is gated with the port itself rather than with a flop.

============================== ========================== =========================================
Term                           Module                     Reason
============================== ========================== =========================================
``pready``                     ``pmd_regs``               Low in reset (interface specification,
                                                          Reset)
``irq``                        ``pmd_regs``               Low from the first cycle of reset
``ch_tready``, ``re_tready``   ``pmd_ingest_skid``        Low in reset in the handset. In the CPE
                                                          the same term faces the DMA streams.
``llr_tvalid``                 ``pmd_pack_drain``         Low in reset in the handset. In the CPE
                                                          the same term faces the DMA write engine.
``arvalid``, ``rready``        ``pmd_dma_arbiter``        No read burst in reset. ``rready`` is
                                                          low in reset and high out of it.
``awvalid``, ``wvalid``,       ``pmd_dma_write_burst``    No write burst in reset. ``bready`` is
``bready``                                                low in reset and high out of it.
Force input of the K-best      ``pmd_core``               Gate open in reset, so that every gated
clock gate                                                flop sees the reset edge
============================== ========================== =========================================

No other handshake is gated with ``rst_n``. A handshake in a reset cycle (a job start,
a QRD input, a read address grant of the DMA, or an LLR beat taken by the CPE write
engine) reaches only flops that are reset at the same edge, and RAM words that are written
again before they are read (see Storage).

Timing
------

Synthesis times the full tops before placement, when wide nets are not yet buffered, so a
ready, valid or enable net that reaches thousands of flop or macro pins, or that is decoded
through several pipeline stages before it reaches a store, can pass there and fail after
placement. The table lists every such net found by reading the RTL of every unit in
``rtl/`` for the nets that enable a store or a register bank. Fanouts are estimated from
the widths of what each net enables, in the handset build, with the CPE in parentheses
where it differs.

.. list-table::
   :header-rows: 1
   :widths: 18 10 20 26 26

   * - Net
     - Unit
     - Fanout (bits)
     - Driven now
     - Fix or reason to keep
   * - ``in.ready`` of ``pmd_rinv``, passed on as ``in.ready`` of ``pmd_select`` and
       ``out.ready`` of ``pmd_qrd``
     - R inversion, selector, QRD
     - About 30,000 register bits in the two units
     - Was decoded from the R inversion's filter state through three pipeline stages,
       then passed combinationally through the selector
     - Fixed. Every stage from the QRD output register to the R inversion's filter takes
       a group only when it is empty, so each ready is the full flag of its own stage
       (``!prep_full`` at the R inversion, ``!metric_valid`` at the selector). A group
       moves at most every other cycle per stage and every third cycle out of the QRD's
       output register, and the R inversion's interval grows by one cycle (32 and 155
       cycles, against a QRD interval of 40 and 144 and a minimum group period of 48 and
       192).
   * - ``param.valid`` (``pmd_grp_param_if``)
     - R inversion
     - Over 12,000: the MVE staging registers 576 (2,304), the K-best row stores 9,120
       in flops and 4 macros, the list LLR label store 2,560, the LMMSE group store, the
       RE issue and packer copies
     - Was a decode of the R inversion's filter state
     - Fixed. ``param.valid`` is a flop that the K-best clock gate, the R inversion's
       broadcast spacing and the checkers read, and each storing unit writes with its own
       flop of ``param.store``. The store flops are loaded from the same decode in the
       same cycle as ``param.valid``, so no cycle is added. Synthesis may merge
       ``param.valid`` into one of the kept store flops, which adds those few loads to
       that one unit's enable. The payload holds in the cycle of valid and the one after
       it.
   * - ``info.valid`` (``pmd_grp_info_if``)
     - Normalizer
     - About 3,900: packer group fields 3,072, RE issue copy 768, K-best register 15
     - Flop, with a five-bit context decode in front of every store entry
     - Kept. The flop drives the context decoders, one per store entry, and no decoded
       enable reaches more than the 96 bits of one packer entry. The K-best domain takes
       its own registered copy (``kbest_info``).
   * - ``kbest_enable``
     - K-best clock gate
     - One clock gate, which clocks about 150,000 flop bits and the K-best macros of the
       handset
     - Flop of the free-running domain (``pmd_kbest_gate``)
     - Fixed. It was an OR of seven signals from six units, two of them launched on the
       gated clock (see Clock gate).
   * - ``read_enable`` of ``pmd_pack_drain`` (``rob_read``)
     - Packer
     - 10 (18) reorder-buffer macros, the ready bit and the read pointer
     - Flop, from the registered fetch decision
     - Fixed. The decision still takes the 32-context slot lookup, the abort bits and the
       drain arithmetic, but it ends in a flop. The drain then fetches at most one entry
       every two cycles, against an RE interval of 4 (8) cycles.
   * - ``issue`` of ``pmd_re_issue``
     - RE issue
     - 8 (16) RE-buffer macros, the read pointer, sequence, index and gap counters
       (about 40 bits)
     - Decoded in the same cycle from the context copies (held, malformed, ready, and
       the slot's abort bit), the gap, credit and drain counters
     - Kept for now. The unit alone is routed with +271.9 ps of setup slack at the slow
       corner (``make pnr SYNTH_TOP=pmd_re_issue_syn``), on a path from the abort input
       through the bank select to a read-enable latch (results document, Layout). A
       registered decision, as in the packer, fixes it
       if the full top fails here, but every interval rule of the issue (gap, drain,
       credits) counts from the decision cycle and has to move with it.
   * - ``accept`` of ``pmd_lmmse_llr``
     - LMMSE LLR
     - 5 (9) group-store macros and 128 (256) hold bits
     - AND of the MVE output valid and tag flops
     - Kept, one gate from flops and far below 2,000 bits
   * - ``accept`` of ``pmd_kbest``
     - K-best
     - About 200 (380) root register bits
     - AND of the MVE output valid and tag flops
     - Kept, one gate from flops
   * - ``loading || popping`` of ``pmd_kbest_sorter``
     - K-best sorter engine
     - Heads 864, and the child rows 2,208 through a row decode, per engine
     - One compare of the level's start and engine fields with the engine's phase flops
     - Kept. Each row has its own decoded enable of 138 bits, so no single net reaches
       2,000 bits.
   * - ``pop`` of ``pmd_kbest_level``
     - K-best level
     - The next layer's row-store read (4 macros for layer 0), the handed row (159 at
       most), tag and search settings (at most 140 (300) bits of received values)
     - OR of the engines' first-pop compares
     - Kept, far below 2,000 bits
   * - ``re.valid`` into ``pmd_mve``
     - MVE
     - 168 (about 350) received bits, tag and two context lookups
     - Flop of the RE issue
     - Kept
   * - ``round_valid`` of ``pmd_list_llr``
     - List LLR
     - 576 (1,152) output LLR bits, by chunk
     - Flop, with a two-bit chunk decode
     - Kept
   * - ``write_valid`` and ``source.valid`` of ``pmd_pack_convert``
     - Packer
     - Write enables of the 10 (18) reorder-buffer macros and the 202 (395)-bit write
       select, and 600 (1,200) hold bits
     - Flops (the K-best source valid is a flop of the gated domain)
     - Kept
   * - ``output_read`` of ``pmd_qrd``
     - QRD
     - The read enables of the 28 (104) row-store macros and the output register's load
       enable
     - Flop, from the registered read decision (count of complete groups, empty flag of
       the output register)
     - Fixed. It was taken off ``out.ready`` earlier (see Latencies and intervals), and it
       was then the empty flag ANDed with the ``rst_n`` port, which put the reset port on
       the path to every row-store macro. The read is now decided a cycle ahead and
       registered, so a group leaves at most every third cycle, far faster than the QRD
       interval. A read in a reset cycle is harmless, because its data reach only the
       output register, whose valid is reset. Placement buffers the net. Both full tops
       have been synthesized with this change, and no path through the read enable misses
       setup (results document, Full tops).
   * - ``fetch_column`` of ``pmd_qrd_step``, the next step's ``serve_column``
     - QRD
     - 3,873 loads on each of three bits and 1,977 on three more, in the handset netlist
       (7,745 on each of seven bits in the CPE)
     - Small logic on the step's sequence count and pivot, both flops
     - Kept. It selects the column that the next step reads from its column buffer
       and the normalizer's channel copy, so its loads are mux selects, two gates from
       flops. It must be timed again when a QRD step is laid out.
   * - ``next_ctx`` of ``pmd_kbest_level``, the read address of the next level's row
       store
     - K-best
     - 2,463 loads on one bit and 1,648 on another, in the handset netlist
     - The context field of the queue entry that the level's read index points to
     - Kept. The row stores of the K-best levels are in flops, so the address is the
       select of a 32-entry read mux whose output is registered. It must be timed again
       when a K-best level is laid out.
   * - Input register enable of ``pmd_rinv`` (``in.valid && in.ready``)
     - R inversion
     - 1,640 loads in the handset netlist (5,495 in the CPE)
     - The AND of the selector's output valid and ``!prep_full``, both flops
     - Kept. One gate from flops. The entries outside the job's layers are masked, not
       assigned zero, because an assigned zero maps as a reset under this enable, and the
       flop map then puts shared high-fanout terms behind it (design review RR7). The QRD
       normalizer's capture is written the same way for the same reason.
   * - ``prep_take`` of ``pmd_rinv``
     - R inversion
     - The inverse stage registers (``inverse_q_re``, ``inverse_tree_re`` and the rest)
       and the start of the back substitution, 6,172 loads in the previous CPE netlist.
       In the current one it is not among the ten nets with the most loads.
     - The AND of the prep stage's done term and ``!inverse_full``. The done term compares
       the count of returned reciprocals with the expected count and checks the stage's
       full, issue, diagonal and settle flops.
     - Kept, with no fix chosen. It is a few gates from flops, but its timing after
       placement is not known, because the R inversion has been laid out only by
       sub-module and each wrapper drives the back substitution's start from a flop.
   * - ``inverse_take`` of ``pmd_rinv``
     - R inversion
     - 5,376 loads in the CPE netlist: the parameter registers that the filter stage
       loads (``param.kb_r_re``, ``param.kb_r_im`` and the rest) and the start of the
       filter and scale
     - The AND of ``inverse_full``, the back-substitution's done flop and the filter
       state, all flops
     - Kept. One gate from flops.
   * - ``out.valid`` of ``pmd_qrd`` (``qrd_out.valid``)
     - QRD, selector
     - 4,710 loads in the CPE netlist: the selector's metric registers, which take the
       group's R and Q
     - The QRD's output valid flop, ANDed with ``!metric_valid`` at the selector
     - Kept. One gate from flops.

The rows with netlist loads come from ``make fanout``, which adds up the loads of every net of a
synthesized netlist through buffers and across the kept hierarchy, and names each net by
its RTL signal. Its ten highest-fanout nets of each top are listed in the results
document (Nets with the most loads). The clocks are left out, because clock-tree synthesis
buffers them.

Port constraints
~~~~~~~~~~~~~~~~

Every block that you synthesize or lay out alone is timed with ``syn/constraints.sdc``. It
has one clock on ``clk`` with a period of 2,353 ps, and every other input and output has a
maximum delay of 30 % and a minimum delay of 5 % of the period (706 and 118 ps). The
delays stand for the registers of the neighbouring units, which in the design are clocked
from the same tree as the block.

The port delays are measured from the clock pin of one register of the block
(``-reference_pin``), not from the clock port. The constraints take the first clock pin
that ``all_registers -edge_triggered -clock_pins`` returns, a flop or a memory macro, and
the flow writes that pin by name into the constraints of every later stage. Before clock-tree synthesis the clock is ideal and
the reference adds nothing, so the synthesis figures do not change. After it, the
reference arrives with the insertion delay of the block's own tree, at each corner, as the
register of a neighbour would. A block with no edge-triggered register is timed from the
clock port.

Timed from the clock port, an input reaches its flop at 118 ps while the flop's clock
comes through the whole tree. A unit laid out alone has a tree far deeper than its size
suggests. The clock-tree step of the flow splits the clock into a tree for the macro clock
pins and a tree for the registers, each under its own root buffer, builds each from
clusters of sinks with BUFx24 buffers only, and then balances the two with delay buffers.
In the QRD row store every sink is four or five buffers deep, and each stage takes 35 to
90 ps at the slow corner. The 1,170 flops of the wrapper are pulled between their pins on
the die edge and the macros, so the sinks spread over most of the die and the leaf nets
are long. At 15 % utilization (``make pnr SYNTH_TOP=pmd_qrd_rows_syn
CORE_UTILIZATION=15``, through an earlier row-store wrapper that
``syn/pmd_ram_1r1w_syn.sv`` has replaced) the tree is 222 to 301 ps at the slow corner and 135 to
198 ps at the fast corner, so against the clock port the 591 input flops missed hold by up
to 184.2 ps before repair, and the repair stopped at the flow's buffer limit. At 30 %
utilization the tree is 224 to 268 ps and 131 to 168 ps. A virtual clock with a fixed
latency was not used, because one figure cannot follow both corners (the tree at the
slow corner is about 1.6 times the tree at the fast corner) or blocks of different sizes.

Because the reference is one register, a port is timed as if the neighbour's register had
the reference's clock arrival. The error is the skew between the reference and the port's
own register, which is at most the skew of the block's tree (44 ps at the slow corner and
37 ps at the fast corner in the row store at 30 %), far less than the minimum port delay.

The memory macros have a hold time of 50 ps on every input in their Liberty views, and the
clock-tree step balances the macro clock pins against the registers with a delay buffer,
so a macro's clock can arrive after that of the flop that drives it. With flops driving
the macros directly, as the QRD step drives its row store from its result registers
through the pass select, ``make pnr`` of the row store at 30 % put its macro clock 10.8 ps
after the launching flop's at the fast corner, and 381 macro input pins missed hold after
clock-tree synthesis by up to 21.7 ps. The repair added 483 buffers there and 54 more
after global routing. It runs on estimated parasitics, and nothing repairs hold after
detailed routing, so the routed row store still missed hold by up to 5.9 ps at 25 write
data pins. A repair margin of 5 ps (``HOLD_SLACK_MARGIN``) does not fit, because the
repair after clock-tree synthesis then stops at the flow's buffer limit.

The latches of ``pmd_ram_1r1w`` (Storage) remove these paths. A macro input is launched by
the falling edge, half a cycle from the macro's hold window, so the row store needs no
hold buffer. The hold check moves to the latch inputs, whose Liberty hold time is a few
picoseconds, and ``make pnr`` reports +32.0 ps there at the fast corner with no repair.
The setup check at a macro pin starts from the falling edge, and logic in front of a latch
can borrow the low phase, so a path into a RAM port keeps its cycle less the delay of the
latch. ``syn/config.mk`` keeps the flow's hold margin of zero.

Flop mapping
~~~~~~~~~~~~

ASAP7 has no flop with a synchronous reset, so every reset flop is a plain flop
(DFFHQx4) with a gate in front of it. The flow's own mapping hands that gate to ABC with
the rest of the flop's input logic, and ABC may merge the two into one function. In the
CPE netlist it turned the wrap bit of the job queue's release pointer into a multiplexer
selected by the bit itself, with 0 on both inputs in reset. The hardware resets, but a
simulation started from X sees an unknown select and keeps the bit unknown for as long as
reset is held, so the CPE's reset-from-X run read an unknown slot count.

``syn/pmd_dff_map.v`` replaces the flow's flop mapping (``DFF_MAP_FILE`` in
``syn/config.mk``). The map builds each reset flop with an AND2x2 (reset to 0) or an
OR2x2 (reset to 1) at its D pin, after all other logic. An enable over which the reset
wins becomes a multiplexer in front of that cell. Where the reset acts only while the flop
is enabled, which Yosys infers when the reset implies the enable, the enable is also a
multiplexer in front of the cell, and the cell takes the reset ANDed with the enable. ABC
does not restructure a mapped cell, so the reset reaches every reset flop through one
gate, and a flop that starts from X takes its reset value at the first reset edge. Yosys
also takes other clear conditions as a synchronous reset (``if (clear) count <= '0``),
and those flops get the same gate. The cost is one gate on the D path of each such flop,
and the enable and reset logic that ABC can no longer merge. In the register file and job
queue with the CPE's parameters, where most flops have a reset, the map adds 17 % cells
and 10 % area (21,514 cells and 2,794 um^2, against 18,347 and 2,548 with the flow's own
mapping). These are from ``make synth SYNTH_TOP=pmd_job_queue_tb SYNTH_PARAMS="CPE 1"
ABC_AREA=1`` with the files of that unit's gate-level run in the results document, once
with the map and once with ``DFF_MAP_FILE=``. In the DMA, where few flops have one, the area is within 0.1 %.

The map does not make every reset robust against X. Where Yosys folds a clear into the
reset and the reset into the enable, and the enable depends on the flop's own output, the
reset term that ABC builds passes through that output. In the CPE job queue this is the
case for the slot states and the bad-group counts (76 flops). They still take their reset
values in the reset-from-X run of that netlist.

The flow does not synthesize again when only the map changes, so delete the build folder
of a block after you change the map.

Area by unit
------------

``make synth`` of a full top reports the cells, area and macros of every unit from the
synthesized hierarchy, and ``make unit-bits`` counts the bits that each unit keeps in
flops, as registers or as arrays of 4,096 bits or fewer, with its adder bits, multipliers
and macros. The results document (Area by unit) gives both tables for both tops. In the
handset the K-best unit takes 56.3 % of the area and the QRD 20.9 %, and in the CPE the
K-best unit takes 39.2 % and the QRD 37.8 % (``make synth SYNTH_TOP=pmd_top_hs
ABC_AREA=1`` and ``make synth SYNTH_TOP=pmd_top_cpe ABC_AREA=1 CORNERS=WC``, on the
current RTL). By bits in flops after every cut, the K-best unit holds 61 % of
the handset and 40 % of the CPE, and the QRD 22 % and 39 %. R inversion comes next in
both, at 6 % of the area or less, and every other unit is below 5 %.

The K-best levels cost the most because every level keeps a whole K-best list per
sorter engine. In the handset a level has four engines. An engine holds a head for each
parent that its level can have, with the parent's next child (54 bits), a row with the
six children of the parent that are still to be merged (138 bits) and the parent's path.
A level can have 16 parents, except the first level, which has one, and the second, which
has at most eight. The 32 engines of the handset hold 87,664 bits, 37 % of all bits in
flops. The engine count follows from the RE interval, because an engine is busy for 2K
cycles per RE, and every engine from the third level on is sized for K of 16, because the
slow class uses all four. The two expanders of a level add about 4,600 bits of pipeline.

The QRD costs its CORDIC lanes. Each of the four column steps in the handset runs a phase
lane and three tree levels, each of 16 micro-rotation stages, so the QRD holds 28,075
adder bits. Its handover buffers stay in flops because each is below the macro threshold.
In the CPE the eight steps and the wider rows make the QRD almost the size of the K-best
unit.

Where area is spent without a throughput reason
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The K-best unit kept state that no throughput figure needs, and the table lists what has
been cut there. Each figure is the change in the K-best unit's bits in flops (registers and
arrays) that ``make unit-bits SYNTH_TOP=pmd_top_hs`` measured across that cut alone. The
cuts after the first two took the handset's K-best unit from 181,425 to 143,236 bits and
from 8 to 4 macros, and the CPE's from 206,365 to 173,121 bits and from 54 to 27 macros
(``make unit-bits SYNTH_TOP=pmd_top_cpe``). Latency, throughput and LLRs did not change.

======================= ======================================================= ========
Storage                 What was cut                                            Handset
                                                                                bits
======================= ======================================================= ========
Level header queues     Received values of the levels at and above the level    5,600
Sorter parent paths     Coordinates at and below the level, which are still     6,912
                        zero (13,056 bits in the CPE)
Expander paths          The same zero coordinates in every pipeline stage       1,890
Expander rows           R entries and interference terms of the levels that     2,392
                        are not decided yet
Expander RE settings    Modulation, PED shift, list sizes and pivots, carried   4,752
                        with every parent. Each stage now loads the settings it
                        reads as the RE's first parent passes, because the lane
                        keeps them until its next RE starts, K_FAST_MAX cycles
                        later at the earliest.
Zero-layer mask         The copy from before the permutation. The mask is now   128
                        permuted in place when the parameters arrive.
Row stores              Imaginary part of the diagonal in the store of the      1,584
                        level of the imaginary part, which does not read it.
                        The second row store cut below puts it back.
Level output registers  Received values that are still zero, and those of the   880
                        last level, which passes none on
Last level header       Search settings that only a level below would read      252
Zero-layer flags        Flags of the layers that are already decided            108
Constant flops          Path entries below a sorter's level, and the root's     429
                        PED, path, last flag and parent count
Sorter heads and rows   Heads and child rows for 16 parents in every engine.    17,760
                        The first level has one parent and the second at most
                        eight, whatever K, so their engines now have one and
                        eight.
Header queue depth      Eight entries in the handset and four in the CPE, where 2,856
                        at most five and three REs are inside a level
Second row store        The store of the level of the real part of each layer.  5,158
                        The level of the imaginary part hands its row on
                        through its header queue, and its store keeps the
                        imaginary part of the diagonal again. This also
                        removes 4 macros in the handset and 25 in the CPE,
                        where the K-best bits in flops fall by 2,226.
======================= ======================================================= ========

Two of these cuts rely on rules from outside the K-best unit, and a bound checker asserts
each of them. ``pmd_kbest_expand_checker`` fails when a lane starts an RE while the first
parent of its previous RE is still loading the stages' settings, which the RE interval
rules out today with no cycle to spare. ``pmd_kbest_context_checker`` fails when an RE of
a context arrives between the context's information and parameter broadcasts, while its
zero-layer mask is not yet permuted.

Other units had such state, and it has been cut as well:

* The LMMSE LLR pipeline carried the axis labels, the bit map, the scale and the shift of
  a layer through all ten stages, although the labels are last used in stage 2, the scale
  in stage 6 and the shift in stage 7. Each of them now goes only as far as the stage that
  reads it. The last-layer flag is decoded from the layer index at the output instead of
  being carried, and the pipeline and the group store keep only the bits of a label or
  bit map nibble that are read (three of four). This saves 431 bits in flops in each
  build, as measured by ``make unit-bits SYNTH_TOP=pmd_top_hs`` and ``make unit-bits
  SYNTH_TOP=pmd_top_cpe``. The store word narrows from 220 to 206 bits in the handset and
  from 384 to 370 in the CPE, which keeps the same number of macros.
* The handset top ties off the read-error mark of the input streams, the ring, the flush
  and the DMA fault input, and drops the slot and group index of the LLR sideband. Tie-offs
  alone leave the logic behind them in a synthesis that keeps the units as modules
  (``SYNTH_HIERARCHICAL=1``), because constants do not cross a kept module boundary.
  ``pmd_ingest``, ``pmd_pack``, ``pmd_regs`` and ``pmd_job_queue`` therefore take a
  ``DMA`` parameter, which ``pmd_core`` sets from ``CPE``, and ``pmd_ingest`` passes it on
  to ``pmd_normalize``. Without it they leave out the read-error mark of the input buffers
  and its group flag, the normalizer's read-error bit, the ingest flush, the read-error
  bit of every packer context, the sideband fields of the packer's output FIFO, the DMA
  fault source of the capture and counters, and the job queue's BUS_ERROR record code,
  its flags of an offered last status beat and its wait for status pending on the way to
  memory. The ring registers, the ring submit path and the RING_HALT interrupt cause
  follow ``CPE`` in ``pmd_regs``. In the handset this saves 14 flop bits and 72 array
  bits (``make unit-bits SYNTH_TOP=pmd_top_hs``), 8 of the flop bits in the job queue and
  2 in the normalizer, and the compare, select and count logic of the fourth fault source.
* The layer count and modulation of a group were kept per context in the K-best unit, the
  list LLR unit, the LMMSE LLR unit and the packer, each as its own 32-entry copy of the
  ``pmd_grp_info_if`` broadcast. They now travel in the RE tag, and the RE issue keeps the
  only copy. The list and LMMSE LLR units no longer take the broadcast at all.

No unit needs the layer count or modulation of a group before its first RE, because the
look-ahead reads on ``next_ctx`` fetch parameters only, and the zero-layer mask that the
K-best unit permutes at parameter time does not depend on them. The packer needs them per
group as well as per RE, because its drain takes a group's byte count when the group
starts and the zero-layer flag of the status word when it ends, also for a group with no
RE. It therefore keeps the byte count, as before, and one zero-layer flag per context in
place of the layer count and the bits per symbol. The tag grows by 6 bits, which every
register and queue entry that holds a tag pays for. The table gives the change in bits in
flops (registers and arrays) of each unit across this cut, measured by ``make unit-bits
SYNTH_TOP=pmd_top_hs`` and ``make unit-bits SYNTH_TOP=pmd_top_cpe``.

=================== ======== ========
Unit                Handset  CPE
=================== ======== ========
``pmd_kbest``       -156     -168
``pmd_list_llr``    -176     -175
``pmd_lmmse_llr``   -120     -120
``pmd_pack``        -180     -180
``pmd_re_issue``    +210     +210
``pmd_mve``         +54      +60
Whole top           -368     -373
=================== ======== ========

The RE issue gains its 32-entry copy (192 bits) and the wider tag in its three pipeline
registers, and the MVE gains only the wider tag.

CPE DMA read side
-----------------

``pmd_dma`` takes the read channels of the AXI4 master on one port and the write channels
on another. The read side (``pmd_dma_read_side``) fetches descriptors and turns each
group's channel and RE buffers into the packets that ingest takes.

======================== ============================ ==============================================
Module                   File                         Role
======================== ============================ ==============================================
``pmd_dma_ring``         ``pmd_dma_ring.sv``          Descriptor fetch, RING_HEAD, halt, RING_FETCH
``pmd_dma_read``         ``pmd_dma_read.sv``          Job tracking, burst sizing and issue, bursts
                                                      in flight, BUS_ERROR, abort drain
``pmd_dma_stream``       ``pmd_dma_stream.sv``        Stream buffer, packet queue, header and
                                                      payload beats (one per stream)
``pmd_dma_arbiter``      ``pmd_dma_arbiter.sv``       AR channel shared by ID, R routed by ID
``pmd_dma_fault_merge``  ``pmd_dma_fault_merge.sv``   One DMA fault per cycle
``pmd_dma_read_side``    ``pmd_dma_read_side.sv``     Ring, read engine, arbiter and fault merge
``pmd_dma_write``        ``pmd_dma_write*.sv``        LLR and status writes, group retirement
======================== ============================ ==============================================

The read engine takes a job when it starts on ``pmd_job_if`` and walks its groups in
order, the channel packet before the RE packet. A burst is sized in one cycle (at most 16
beats, within the packet and the 4 KB page) and issued in a later cycle once its stream
buffer has room for all of it, fewer than 8 bursts are in flight and, for a packet's first
burst, the stream's four-entry packet queue has space. The issue reserves the burst's
beats in the buffer and records the burst in the in-flight queue. Data of ID 0 returns in
issue order, so the head of that queue names the stream of every beat. A failed beat is
written as zero with an error flag, and the first failed beat of a group raises BUS_ERROR.

Bursts are issued in strict group order, and a packet's header is offered as soon as its
first burst is issued. Ingest can therefore see both headers of a group before any of its
data is in, and a buffer only ever waits for ingest to take data that ingest is able to
take. This matters because an RE packet of a 4-RB group (96 buffer beats) is larger than
the 64-beat RE buffer.

A channel burst is also held until ingest's RE buffer can take the group's whole RE packet
and every RE beat that the RE stream holds or has reserved, with 3 REs spare. Ingest
registers the free slots of its RE buffer on ``re_room`` of ``pmd_flush_if``. The spare
covers what neither count holds: the beat in the stream's output register, the two beats
of ingest's input buffer, an RE whose lanes are part written, and the cycle of the
register. Without the hold, a channel read with a full RE buffer at K=16 waits in the stream
buffer for the previous group's REs and in ingest for its own, about 1,250 cycles, before
the QRD takes it, and with the QRD's own 1,542 cycles up to the rank decision
RANK_DEFICIENT misses the 2,000-cycle capture bound. The hold costs no throughput, because
it waits only while the RE buffer is nearly full, which it is only when the RE path is the
slower side.

The first burst of a channel packet is also held while two or more channels are on their
way to the QRD (``DMA_CHANNELS_AHEAD`` in ``pmd_pkg``). The count adds the channel packets
that the channel stream has queued or is sending (``packets`` on ``pmd_dma_stream_if``) to
``channels_held`` on ``pmd_flush_if``, which ingest registers as one for its open group,
one for a group at the normalizer and one for a QRD offer that waits. The later bursts of
a packet and all RE bursts are not held by the count, and a packet once started is read
whole. A channel whose packet is still being sent into an open group counts twice, which
only delays the next read. Every counted channel leaves the count through ingest, the
normalizer and the QRD without waiting for a later read, which keeps the count free of
deadlock.

Without this hold the DMA, which reads a 2-RB group in about 97 cycles, runs ahead of the
QRD, which takes a group every 144, and a channel queues behind earlier groups long enough
to miss the capture bound (2,055 cycles in ``test_top_cpe[fault_capture_rank_deficient_2rb]``
before the hold). The capture figures with the hold are in Capture of a singular channel.
The CPE throughput jobs (2-RB groups, read latency 64) still run at 8.000, 7.994 and
15.983 cycles per RE (``make test``, ``test_top_cpe[throughput_lmmse]``,
``[throughput_kbest8]`` and ``[throughput_kbest16]``).

Each buffer beat gives two stream beats, the low half first. The registered output of the
buffer RAM holds the beat being sent, and the next RAM read is issued with the handshake of
the high half, so a stream sends one beat per cycle. ``tuser`` is the OR of the error flags
of the packet's beats, shown on ``tlast``.

When an abort hits the job that the engine holds, it stops issuing and both streams drain.
A stream that has offered a header keeps taking the reserved beats of that packet, and once
nothing reserved is left it sends the rest of the packet as zero beats. Everything else
that arrives is dropped, and the packet queue is cleared. The drain register drives
``busy`` on ``pmd_flush_if`` and falls once both streams are empty and no burst is in
flight, which holds ingest in its flush. The engine takes the next job after that. A job
can start during a drain only when the abort hit a job whose input ingest had already
finished, and it then waits in a one-entry register, which an abort of that job clears.

The ring unit reads one descriptor at a time and holds it on the submit path until the
register file accepts it. After a failed read it waits until HALTED is set before it may
read again, so a clear of HALTED always restarts from the failing entry. It drives
``busy`` on ``pmd_ring_if`` (RING_CTRL.BUSY) from the read request until the descriptor
enters, and after a failed read until HALTED shows, so that firmware never reads the ring
as idle and not halted while a fetch is still open. The register file pulses
``head_clear`` on ``pmd_ring_if`` in the access cycle of every write to RING_BASE_LO,
RING_BASE_HI or RING_SIZE, whatever its strobes, and the ring unit sets RING_HEAD to zero
at that edge, also over a descriptor that enters in the same cycle. The arbiter grants the
ring first and keeps a grant until ``arready``, so the address stays stable. Read data is
registered once before it is routed, and ``rready`` is ``rst_n``. The fault merge keeps a
two-entry queue per side and sends the lower code first, the read side on a tie.

The read side's sustained rate was measured by ``make test`` (``test_dma_read.py``,
sustained_rate) with 8-layer 2-RB groups and the streams always ready:

============= ===================== ==========
Read latency  Cycles per group      Target
============= ===================== ==========
64 cycles     97                    192
128 cycles    124                   192
============= ===================== ==========

CPE DMA write engine
--------------------

``pmd_dma_write`` takes the core's LLR stream and writes every group to memory as the
LLR output section of the interface specification gives. It has three units that share
a table of four group entries. An entry is opened by a group's first beat and freed when
the group retires, so at most four groups are between the core and the job queue.

=========================== ============================================================
Module                      Role
=========================== ============================================================
``pmd_dma_write_pack``      Job table, pairing of LLR beats into 128-bit words, group
                            open and close, group and status block addresses
``pmd_dma_write_burst``     Burst forming, write address and write data channels
``pmd_dma_write_track``     Write responses, status block requests, retirement,
                            ``pending``, fault BUS_ERROR
=========================== ============================================================

``pmd_dma_write_pack`` writes each pair of 64-bit beats (the even beat in bits 63:0) into
a 64-word buffer (``pmd_ram_1r1w``, 128 bits wide) and pads a group's odd last beat with
zeros. At a job start it stores the job's llr_addr, last group index, size and job ID by
slot. The group address pipeline takes eight cycles from the group's first beat: it forms
the stride from group_rbs, layers and modulation with one multiply per stage, multiplies
it by the group index, and adds the result to llr_addr in 32-bit halves. A beat may
therefore follow its job start in the next cycle.

The burst unit cuts each group's words into bursts in order. A burst ends after 16 words
or at a 4 KB boundary, and a shorter burst is formed only once the group has closed, so
every burst's words are in the buffer before its address is issued. A group closes when
its status beat is offered, before the handshake, because the status beat of a job's last
group is taken only after its status block is in memory. Status block requests
go ahead of LLR bursts on the address channel. At most eight bursts are between the
address being loaded and its response, and the data of a burst starts only after its
address has been taken. Every write uses ID 0, so responses arrive in issue order and the
tracker matches them with a queue of the issued bursts.

The tracker requests a group's status block once every LLR burst of the group has its
response, with the code replaced by BUS_ERROR after an LLR burst error unless the group is
ABORTED. A group retires once its status block response has arrived and the core's status
pulse has been seen. The status beat of a job's last group is held on the stream until its
status block response has arrived, so that group always retires last. ``pending[slot]`` is
set from the core's status pulse of a group of that slot through the cycle of its retire
pulse.

With 64-cycle write responses and whole groups of 8 layers, 64-QAM and 2 RBs sent at one
beat per cycle, no beat waits except the job's last status beat (``sustained_rate`` in
``test_dma_write.py``).

