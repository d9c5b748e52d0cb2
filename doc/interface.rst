Interface specification
=======================

The detector is controlled over APB4 and moves data on AXI4-Stream (handset build,
``pmd_top_hs``) or through a 128-bit AXI4 master (CPE build, ``pmd_top_cpe``). Firmware
describes each job with a descriptor. A job is a run of resource-block groups that share
one configuration. For every group the block reads one channel matrix and the received
vectors of the group's resource elements (REs), and it writes the LLRs of every bit of
every layer of every RE, followed by one group status word. When the last group of a job
has left, one completion record is pushed into the completion FIFO.

Every number that a testbench needs is in this document or in the arithmetic
specification. Where the two overlap, this document rules on what is
seen at the ports and the arithmetic specification rules on values.

Builds
------

========================== ================== ====================
Parameter                  Handset            CPE
========================== ================== ====================
Receive antennas (NR)      4                  8
Layers per job             1 to 4             1 to 8
RBs per group              1 to 4             2 to 4
REs per group              12 to 48           24 to 48
RE interval, LMMSE or K<=8 4 cycles           8 cycles
RE interval, K of 9 to 16  8 cycles           16 cycles
Descriptor slots           4                  4
Group contexts             32                 32
========================== ================== ====================

Ports
-----

All ports are synchronous to ``clk``. Each top has flat ports.

Handset top ``pmd_top_hs``:

================= ===== ====== ==========================================================
Port              Dir   Width  Description
================= ===== ====== ==========================================================
clk               in    1      Clock, 425 MHz
rst_n             in    1      Synchronous reset, active low
psel              in    1      APB4 select
penable           in    1      APB4 enable
pwrite            in    1      APB4 write
paddr             in    12     APB4 byte address
pwdata            in    32     APB4 write data
pstrb             in    4      APB4 write strobes
pprot             in    3      APB4 protection, ignored
prdata            out   32     APB4 read data
pready            out   1      APB4 ready
pslverr           out   1      APB4 error
ch_tvalid         in    1      Channel stream valid
ch_tready         out   1      Channel stream ready
ch_tdata          in    64     Channel stream data
ch_tlast          in    1      Channel stream end of packet
re_tvalid         in    1      RE stream valid
re_tready         out   1      RE stream ready
re_tdata          in    64     RE stream data
re_tlast          in    1      RE stream end of packet
llr_tvalid        out   1      LLR stream valid
llr_tready        in    1      LLR stream ready
llr_tdata         out   64     LLR stream data
llr_tlast         out   1      LLR stream end of group
llr_tuser         out   1      LLR stream status beat marker
irq               out   1      Interrupt, active high, level
================= ===== ====== ==========================================================

CPE top ``pmd_top_cpe`` has ``clk``, ``rst_n``, the same APB4 slave and ``irq``, and one
AXI4 master:

================= ===== ====== ==========================================================
Port              Dir   Width  Description
================= ===== ====== ==========================================================
m_axi_awid        out   4      Write ID, always 0
m_axi_awaddr      out   64     Write address, a multiple of 16
m_axi_awlen       out   8      Beats minus one, 0 to 15
m_axi_awsize      out   3      Always 4 (16 bytes)
m_axi_awburst     out   2      Always INCR (1)
m_axi_awlock      out   1      Always 0
m_axi_awcache     out   4      Always 3 (bufferable, modifiable)
m_axi_awprot      out   3      Always 0
m_axi_awqos       out   4      Always 0
m_axi_awvalid     out   1      Write address valid
m_axi_awready     in    1      Write address ready
m_axi_wdata       out   128    Write data
m_axi_wstrb       out   16     Always all ones
m_axi_wlast       out   1      Last beat of a burst
m_axi_wvalid      out   1      Write data valid
m_axi_wready      in    1      Write data ready
m_axi_bid         in    4      Write response ID, ignored
m_axi_bresp       in    2      Write response, SLVERR or DECERR is an error
m_axi_bvalid      in    1      Write response valid
m_axi_bready      out   1      Write response ready, high out of reset
m_axi_arid        out   4      Read ID, 0 for group reads, 1 for descriptor reads
m_axi_araddr      out   64     Read address, a multiple of 16
m_axi_arlen       out   8      Beats minus one, 0 to 15
m_axi_arsize      out   3      Always 4 (16 bytes)
m_axi_arburst     out   2      Always INCR (1)
m_axi_arlock      out   1      Always 0
m_axi_arcache     out   4      Always 3 (bufferable, modifiable)
m_axi_arprot      out   3      Always 0
m_axi_arqos       out   4      Always 0
m_axi_arvalid     out   1      Read address valid
m_axi_arready     in    1      Read address ready
m_axi_rid         in    4      Read data ID
m_axi_rdata       in    128    Read data
m_axi_rresp       in    2      Read response, SLVERR or DECERR is an error
m_axi_rlast       in    1      Last beat of a burst
m_axi_rvalid      in    1      Read data valid
m_axi_rready      out   1      Read data ready, high out of reset
================= ===== ====== ==========================================================

Every burst is INCR with 16-byte beats, at most 16 beats long, and never crosses a 4 KB
boundary. There are no narrow transfers. The slave must return the read data of each ID
in request order, as AXI4 requires, and may interleave the two IDs.

APB4 accesses complete in their access phase (no wait states) while the block is out of
reset. Addresses are byte addresses of 32-bit registers, ``paddr[1:0]`` is ignored, and
``pstrb`` selects the bytes written on every writable register. An access to an
unmapped address reads zero, writes nothing and returns ``pslverr``. ``prdata`` is zero
outside the access phase of a read, and ``pslverr`` is high only with ``pready``.

Reset
-----

``rst_n`` is synchronous and resets the whole block, which is one clock and reset domain.
``rst_n`` may be low for one cycle or more. While ``rst_n`` is low, ``pready`` is low,
``ch_tready``, ``re_tready`` and ``llr_tvalid`` are low, ``irq`` is low, and the CPE master
raises no ``arvalid``, ``awvalid`` or ``wvalid`` and holds ``bready`` and ``rready`` low. A
reset in mid-traffic truncates every packet in flight, so the neighbouring blocks must
share the reset. In the CPE this includes the interconnect and the memory:
bursts in flight when ``rst_n`` falls are abandoned, and no response to a request made
before the reset may arrive after it. Reset empties the descriptor slots and the
completion FIFO, and every register reads zero after it except ID, BUILD and VERSION,
which are constants, and the threshold and bit-label tables, which are not reset. Firmware
must load the tables before it submits a job. The first cycle after ``rst_n`` rises
accepts an APB access whose access phase is that cycle, and a stream beat.

Streams (handset)
-----------------

Samples
~~~~~~~

A complex sample is 32 bits: real part in bits 15:0 and imaginary part in bits 31:16,
both two's complement. A 64-bit beat carries two samples, the even-numbered one in bits
31:0.

Packets
~~~~~~~

Each group is carried by one channel packet on the channel stream and one RE packet on the
RE stream. A packet is one header beat followed by its payload beats, and ``tlast`` is
set on its last beat and nowhere else.

Header beat:

========== ===================== =========================================================
Bits       Field                 Meaning
========== ===================== =========================================================
7:0        job_id                Job ID of the descriptor
23:8       group_index           Group index within the job, from zero
25:24      type                  0 channel packet, 1 RE packet
31:26      reserved              Ignored
47:32      beats                 Number of payload beats that follow
63:48      reserved              Ignored
========== ===================== =========================================================

Channel packet payload: the NR x L channel matrix of the group (L layers), column by
column. Sample index ``s = l * NR + r`` holds H[r][l], so the payload is ``L * NR / 2``
beats.

RE packet payload: the received vectors of the group's REs in subcarrier order, NR
samples per RE, antenna 0 first. Sample index ``s = n * NR + r`` holds y_n[r], so the
payload is ``N * NR / 2`` beats for N REs (12 per RB).

The model is y = H x + n with unit-energy symbols and complex noise of variance sigma
squared per receive sample, sigma being the descriptor's noise level in sample units.

LLR stream
~~~~~~~~~~

For each group the LLR stream carries the group's LLRs in data beats (``tuser`` low,
``tlast`` low), then one status beat (``tuser`` high, ``tlast`` high). Groups leave in job
order and, within a job, in group order. The LLR of RE ``n``, layer ``l`` and symbol bit
``b`` has index ``i = (n * L + l) * Q + b``, where Q is the number of bits per symbol
(2, 4 or 6). It is placed in beat ``i / 8``, bits ``8 * (i % 8) + 7`` to ``8 * (i % 8)``.
The last data beat is padded with zero bytes. A group therefore has
``ceil(N * L * Q / 8)`` data beats. LLRs are two's complement, positive when the bit is
more likely 0, and always within ``[-clip, +clip]`` of the job's descriptor. Layers are in
the order of the channel matrix columns and bits in the order of the bit-label table's bit
map.

Status beat:

========== ===================== =========================================================
Bits       Field                 Meaning
========== ===================== =========================================================
3:0        code                  Group status code
7:4        reserved              Zero
15:8       flags                 Group flags
23:16      job_id                Job ID
39:24      group_index           Group index
43:40      exponent              Shared exponent e of the group
51:44      input_sat_count       Input samples at full scale plus y overflows, saturating
63:52      llr_sat_count         LLRs saturated to the clip, saturating
========== ===================== =========================================================

Group status codes:

===== ============= ==============================================================
Code  Name          Meaning
===== ============= ==============================================================
0     OK            Group detected
1     MALFORMED     A packet of the group was missing, mismatched or of wrong length
2     ABORTED       The job was aborted while the group was held in the block
3     BUS_ERROR     CPE only, an AXI error response on the group's reads or writes
===== ============= ==============================================================

Group flags (bit of the flags field):

=== =============== =================================================================
Bit Name            Set when
=== =============== =================================================================
0   SIGMA_ZERO      The group's scaled sigma (sigma_e) is zero
1   RANK_DEFICIENT  A diagonal element of R is below the rank threshold
2   ZERO_LAYER      A column of the group's channel matrix is exactly zero
3   INPUT_SAT       An input sample component is -32768 or 32767
4   Y_OVERFLOW      A received sample overflowed its word after the exponent shift
5   KBEST           The group was detected by the K-best path
6   RECIP_SAT       A reciprocal of zero was saturated
7   LLR_SAT         At least one LLR was saturated to the clip
=== =============== =================================================================

A MALFORMED group carries zero LLRs of the size given by its descriptor (N, L and Q), and
its flags, exponent and counts are zero. An ABORTED group status beat may follow a
partial group, or stand alone (see Abort).

Jobs
----

Descriptor
~~~~~~~~~~

A descriptor is sixteen 32-bit words, the same image in the staging registers and, in the
CPE, in memory (little-endian, word 0 first).

====== ======= ============== ==================================================================
Word   Bits    Field          Meaning
====== ======= ============== ==================================================================
0      7:0     job_id         Job ID, echoed in headers, status beats and the completion record
0      11:8    layers         Layers L, 1 to NR
0      13:12   modulation     0 QPSK, 1 16-QAM, 2 64-QAM
0      20:16   k              K-best list size, 1 to 16
0      25:24   det_mode       0 automatic, 1 force LMMSE, 2 force K-best
0      28      bank           Threshold and bit-label table bank
1      19:0    sigma          Noise standard deviation, unsigned, 4 fraction bits, sample units
2      11:0    gain           Output gain, unsigned, 8 fraction bits
2      22:16   clip           LLR clip, 1 to 127
3      2:0     group_rbs      RBs per group, 1 to 4 (CPE 2 to 4)
3      31:16   group_count    Groups in the job, 1 to 65535
4, 5           channel_addr   CPE: channel buffer address, low word first
6, 7           re_addr        CPE: RE buffer address, low word first
8, 9           llr_addr       CPE: LLR buffer address, low word first
10-15          reserved       Ignored
====== ======= ============== ==================================================================

Bits of a word that no field names are ignored.

Validation
~~~~~~~~~~

A descriptor is checked when it enters a slot. It is rejected when any of the following
holds, and the first rule that fails in this order gives the fault code:

1. layers is 0 or above NR, modulation is 3, k is 0 or above 16, det_mode is 3, clip is 0,
   group_rbs is 0, above 4 or (CPE) below 2, or group_count is 0 (fault DESC_FIELD).
2. CPE only: channel_addr, re_addr or llr_addr is not a multiple of 16 (fault DESC_FIELD).
3. job_id equals the job ID of a descriptor already held in a slot, rejected or not
   (fault DESC_DUP_ID).

A rejected descriptor stays in its slot as a placeholder. It starts no input, produces no
group and no LLR, and completes in order with code DESC_ERROR. Its fault is captured in
the cycle after the submit.

Order and completion
~~~~~~~~~~~~~~~~~~~~

Jobs start in submit order. Several jobs can be in the block at once. Groups leave in
order, so completion records are pushed in submit order. A job's record is pushed when
its last group status beat has left and the records of all earlier jobs have been pushed.
A placeholder's record is pushed as soon as the records of all earlier jobs have been
pushed. A slot is released when firmware pops its completion record, so the completion
FIFO, as deep as the slots, never overflows.

Completion codes: 0 OK (every group OK), 1 DESC_ERROR (placeholder), 2 GROUP_ERROR (at
least one group MALFORMED), 3 ABORTED, 4 BUS_ERROR (CPE). When several apply, the first in
the order DESC_ERROR, ABORTED (the job was aborted or a group was ABORTED), BUS_ERROR,
GROUP_ERROR is reported. The record also counts the job's status beats that left with a code
other than OK, saturating at 65535, which is zero for a placeholder. Groups of an aborted
job that send no status are not counted. Records are pushed at most one per
cycle, and a record is pushed within five cycles of becoming eligible.

Matching packets to jobs
~~~~~~~~~~~~~~~~~~~~~~~~

Ingest works on one job at a time, the oldest started job whose input is not finished,
and expects its groups in order. For each expected group it classifies the packet at the
head of each stream by its header:

* MATCH: the job ID of the expected job, the expected group index and the stream's type.
* AHEAD: the stream's type with the expected job's ID and a higher group index, or with the
  job ID of a job queued behind the expected job that is not a placeholder.
* STRAY: anything else (a lower group index, a wrong type whatever the job ID and group
  index, or a job ID that is neither the expected job's nor that of a queued job).

A STRAY packet is dropped whole, up to its ``tlast``, its fault (PKT_STRAY, with the job
ID and group index of the dropped header) is captured, and the stream's next header is
classified. The expected group is decided once both streams present a header that is not
STRAY. When both hold a MATCH the group is read. When either holds an AHEAD packet, the
expected group is MALFORMED, a MATCH packet on the other stream is dropped, the packet
that was AHEAD is kept, and the next group is expected. When the expected job has no
groups left, or a packet is AHEAD with another job's ID and every remaining group of the
expected job has been reported MALFORMED, the job's input is finished. Every missing group
is thus reported MALFORMED in order, with fault PKT_HEADER, and a stray packet harms no
job. Firmware must submit a job before its packets arrive, because a packet whose job ID
is in no slot is dropped.

A MATCH packet whose ``beats`` field differs from the expected payload length, or whose
``tlast`` does not fall on the expected last beat, makes the group MALFORMED (fault
PKT_LENGTH). Beats beyond the expected length are dropped up to ``tlast``, and a packet
that ends early is not waited for beyond its ``tlast``.

While no job is started, ingest takes at most two beats of each stream into its input
buffer and then holds ``tready`` low. Those beats are classified when the next job starts.
Ingest starts the next job as soon as the previous job's input is finished, independently
of how far that job's groups are through the block.

Faults
~~~~~~

Every fault is captured when it is detected: the fault capture register holds the first
fault's code, job ID and group index until firmware clears it, the counter of the fault's
code counts every occurrence, and the FAULT interrupt cause is set. Capture happens within
2,000 cycles of the block accepting the faulty descriptor or input beat, and for
SIGMA_ZERO, RANK_DEFICIENT, ZERO_LAYER and INPUT_SAT within 2,000 cycles of the last beat
of the group's input, provided that the LLR stream is not held off for longer than that.
The last beat of the group's input is the handshake of the last beat of the later of the
group's two packets in the handset, and the R handshake of the last beat of the group's
channel and RE reads in the CPE.
A group raises PKT_LENGTH at most once, whichever of its packets is wrong, ZERO_LAYER at
most once and INPUT_SAT at most twice, once for input samples at full scale and once for received
samples that overflow after the exponent shift. Ingest raises both, the second once it
holds the group's exponent and all its REs (at the latest when the group takes its
context), so that a late RE of a slow group is not reported only when it is issued. A
MALFORMED group raises only its packet fault. Faults that belong to no group (DESC_FIELD,
DESC_DUP_ID and ABORTED) are captured with group index 0.

====== ================ ================================ ====================================
Code   Name             Detected                         Outcome
====== ================ ================================ ====================================
1      DESC_FIELD       job queue, at submit or fetch    placeholder, completion DESC_ERROR
2      DESC_DUP_ID      job queue, at submit or fetch    placeholder, completion DESC_ERROR
3      PKT_HEADER       ingest, at a header              group MALFORMED, zero LLRs
4      PKT_LENGTH       ingest, at the wrong beat        group MALFORMED, zero LLRs
5      PKT_STRAY        ingest, at the header            packet dropped, no group affected
6      SIGMA_ZERO       ingest, at the group's start     flag SIGMA_ZERO, LLRs bounded
7      RANK_DEFICIENT   QRD                              flag RANK_DEFICIENT, LLRs bounded
8      ZERO_LAYER       ingest, at the channel packet    flag ZERO_LAYER, the layer's LLRs zero
9      INPUT_SAT        ingest                           flag INPUT_SAT or Y_OVERFLOW, counted
10     ABORTED          job queue, at the abort          completion ABORTED
11     BUS_ERROR        CPE DMA                          group BUS_ERROR, completion BUS_ERROR
12     RING_FETCH       CPE DMA, at a descriptor read    ring halted, RING_HALT interrupt cause
====== ================ ================================ ====================================

A zero-energy layer gives zero LLRs for all its bits, whichever detector runs and whatever
sigma is. With sigma zero the group is processed without the extension rows, the LLR
scales saturate, and every LLR is within the clip.

Abort
~~~~~

Firmware aborts a job by writing its job ID to the ABORT register. The abort takes effect
only if the job is in a slot and its last group status beat has not left the block by the
cycle in which the write completes. The result is reported in ABORT_STATUS:

* A queued job that has not started becomes a placeholder and completes ABORTED in order.
* A running job stops at ingest (its remaining packets are then STRAY and dropped), the RE
  issue issues no further RE of the job, and LLRs of its REs in flight are suppressed. The
  group being output, if it is one of the job's, is closed with its data beats so far and
  an ABORTED status beat with ``tlast``. Every other group of the job that holds a context
  then sends one ABORTED status beat (one beat, ``tuser`` and ``tlast`` high), in order,
  and its context is freed. Groups not yet read by ingest send nothing. The job completes
  ABORTED after its last such beat.
* An ID in no slot, or a job whose last status beat has left, is reported not found and
  nothing changes.

An abort written in the same cycle as the job's last status beat handshake is too late. A
beat already offered on the LLR stream is sent unchanged, so an abort written while the
job's last status beat is offered is too late as well. An ABORTED status beat carries zero
flags, exponent and counts, as a MALFORMED one does. An
abort of a job that is already aborted, or of an ID held only by placeholders, is not
found. An abort that takes effect completes the job ABORTED even when its last group was
OK, and it wins over a job start in the same cycle.

An abort of a running job acts on ingest, the RE issue and the packer in the second cycle
after the write completes. Beats offered on the LLR stream in or before that cycle leave
unchanged, so a group whose status beat is offered by then keeps its status and all its data
beats. A status beat that is queued behind the offered beat at that point leaves as an
ABORTED beat, and a queued data beat of the job is dropped.

When ingest is still reading the aborted job, its input ends at once. A packet of the job
that is being read is dropped up to its ``tlast`` without a fault, and so is a group that
has been read but not yet handed on to take a context. A group that is waiting for a
context gets one and sends its ABORTED status beat in order. No group of such a job carries
the job's last group index, so the job completes once its input has ended and none of its
groups holds a context, which also covers a job that holds no context at all. Ingest then
starts the next job, and later packets of the aborted job are STRAY.

Packets are matched by their headers alone. Once the aborted job's record has been popped,
its job ID can be submitted again, and in the handset a packet of the aborted job that
ingest has not yet dropped when a job with that ID starts is classified against the new job
like the new job's own packets. A MATCH is read as the new job's group, with the aborted
job's data, an AHEAD packet makes the new job's groups before it MALFORMED, and a lower
group index is STRAY. While no job is started, ingest takes at most two beats of each
stream and holds the rest, so a late packet of an aborted job waits at the input for the
next job that starts. Before you reuse the ID of an aborted handset job, make sure that no
packet of that job can still reach the block, or submit the next job with another ID. In the
CPE the flush keeps every packet of the aborted job away from later jobs (see Abort in the
CPE).

The REs of the job that were issued before the abort still pass through the detectors, and
their LLRs are dropped in the packer.

CPE DMA
~~~~~~~

In the CPE the DMA fetches descriptors from a ring in memory, reads every group's input
from memory and turns it into the same channel and RE packets that the handset streams
carry, and writes every group's LLRs and status to memory. Packet matching, validation,
placeholders, faults and completion records work as in the handset.

Descriptor ring
^^^^^^^^^^^^^^^

The ring is an array of RING_SIZE descriptors of 64 bytes at RING_BASE, each the sixteen
words of the descriptor table in order. RING_SIZE must be a power of two from 1 to 256,
and with any other value nothing is fetched. RING_HEAD and RING_TAIL count entries modulo
twice RING_SIZE, so the ring is empty when they are equal and full when they differ by
RING_SIZE. The DMA uses only the bits of RING_TAIL that count modulo twice RING_SIZE and
ignores the bits above them (bits 8:3 when RING_SIZE is 4), which still read back as
written. Entry ``i`` is at ``RING_BASE + 64 * (i mod RING_SIZE)``. A write to
RING_BASE_LO, RING_BASE_HI or RING_SIZE sets RING_HEAD to zero. Firmware changes them only
while RING_ENABLE is clear and RING_CTRL.BUSY reads zero, and then writes RING_TAIL.
RING_CTRL.BUSY is set while a descriptor read is in flight or a fetched descriptor waits
for a slot. RING_TAIL may be written at any time.

The DMA reads the descriptor at RING_HEAD with one 4-beat burst (ID 1) when RING_ENABLE is
set, RING_CTRL.HALTED is clear, RING_HEAD differs from RING_TAIL and a descriptor slot is
free. At most one descriptor read is in flight. The descriptor is entered into a slot
exactly as a JOB_SUBMIT would enter the staging words, and it is validated then, so its
faults are captured in the cycle after it enters and the 2,000-cycle capture bound runs
from that cycle. RING_HEAD advances by one in the cycle in which it enters. If no slot is
free when the data arrives (an APB submit took it), the descriptor waits until one is. A
JOB_SUBMIT over APB in the same cycle is entered first. Clearing RING_ENABLE stops further
reads, and a read in flight still enters its descriptor.

An error response (SLVERR or DECERR) on any beat of a descriptor read halts the ring when
the read's last beat arrives. The descriptor is not entered, RING_HEAD stays on the
failing entry, RING_CTRL.HALTED is set, fault RING_FETCH is captured with job ID 0 and
group index RING_HEAD, and the RING_HALT interrupt cause is set. Clearing RING_CTRL.HALTED
reads the same entry again.

Group input
^^^^^^^^^^^

When ingest starts a job that is not a placeholder, the DMA reads its groups in order.
For group ``g`` of a job with L layers and N REs per group, the channel matrix is read from
``channel_addr + g * L * NR * 4`` and the REs from ``re_addr + g * N * NR * 4``, in the
packet payload order of the handset streams with 4 bytes per sample, and the DMA passes
ingest a channel packet and an RE packet with headers made from the descriptor. Group
reads use ID 0. The DMA keeps up to 8 group read bursts in flight and issues a burst only
when its stream buffer has room for all of its data (32 beats for channel matrices, 64 for
REs), so ``m_axi_rready`` is always high. This holds one RE every 8 cycles at 8 layers,
64-QAM and 2-RB groups for any read latency up to 128 cycles. The header beat of a packet is
offered once the packet's first burst has been issued, without waiting for its data,
because an RE packet of a 4-RB group is larger than the RE stream buffer.

The channel matrix of a group is read only when the core's RE buffer, which holds 512 REs,
has room, counted in stream beats, for the group's whole RE packet, every beat that the RE
stream buffer holds or has reserved for a burst in flight, and 3 REs more. The 3 REs cover
the beats on their way from the stream buffer into the RE buffer (the beat in the stream's
output register, ingest's input buffer and an RE whose lanes are part written). The room
is taken a cycle old.
Ingest therefore never waits for RE buffer room between the read of a channel and the end
of its group's RE packet, and a channel reaches the QRD soon after it is read, whatever
the RE rate. With a slow detector (K=16) the channel read waits instead, and the wait
costs no throughput, because the RE buffer holds far more REs than one read latency
covers. A channel matrix is also read only while fewer than two channel matrices whose
reads have been issued are still to be taken by the QRD, which takes one every 144 cycles,
so a channel never queues behind more than one other group on its way to the QRD. A group
that gets no QRD (MALFORMED, BUS_ERROR or of an aborted job) leaves that count when ingest
allocates its context, or at the abort.

An error response on any beat of a group's reads makes the group BUS_ERROR. The failing
beat's data is replaced by zero and the packet is passed on whole, and the group then
carries zero LLRs of its descriptor's size and a status word with code BUS_ERROR and zero
flags, exponent and counts, as a MALFORMED group does. Fault BUS_ERROR is captured with the
job ID and group index at the group's first read error, no packet fault is raised, and a
group with a read error raises no fault of its data.
An error on a read that is drained after an abort (see Abort in the CPE) raises the fault
in the same way, and no group carries it.

LLR output
^^^^^^^^^^

The LLRs of group ``g`` are written from ``llr_addr + g * S`` with
``S = 16 * ceil(N * L * Q / 16) + 16``, in the byte order of the handset LLR stream,
padded with zero bytes to a multiple of 16 bytes. The group's status block follows at
``llr_addr + g * S + S - 16``: bytes 0 to 7 hold the status word of the handset status
beat and bytes 8 to 15 are zero. Writes use ID 0, all byte strobes, and at most 8 write
bursts in flight. A burst is started only when all of its data is in the DMA, so its
beats follow each other without waiting on the core.

A group's status block is written after the write responses of all the group's LLR
bursts. A group's status has left the block when the write response of its status block
has arrived, and the group then counts for the completion record, the statistics counters
and the abort rule as a status beat that has left the handset does, with the code it is
retired with (BUS_ERROR after a write error). The DMA takes the
status beat of a job's last group from the core only after that response, so the beat
stays offered inside the block until the job's last status block is in memory.

An aborted group is written as it leaves the core. A group closed by an abort writes its
LLR beats so far (padded to 16 bytes) and its status block, and an ABORTED group that
sends a lone status beat writes its status block only.

An error response on a write makes the group BUS_ERROR unless it is ABORTED. After an
error on an LLR burst the status block is written with code BUS_ERROR and its other fields
unchanged. After an error on the status block the group is reported BUS_ERROR to the job
queue. Fault BUS_ERROR is captured with the job ID and group index at the group's first
write error. A job with a BUS_ERROR group completes BUS_ERROR (the code order is given
under Order and completion), and the completion and interrupt follow the write response
of the job's last status block.

Abort in the CPE
^^^^^^^^^^^^^^^^

An abort of a queued CPE job acts as in the handset, and the DMA reads nothing for it.
When an abort ends the input of the job that the DMA is reading, the DMA issues no further
read for that job, and ingest flushes both streams. A packet whose header beat the DMA has
offered to ingest is completed to its full length. Its beats carry the data of the reads
issued before the abort and zero in place of data that was never requested. The data of
reads for packets not yet begun is received and dropped. Ingest takes and drops every beat
of both streams, without a fault, until the DMA has completed every packet it had begun
and received every read it had issued for the job, and only then starts the next job,
whose reads the DMA then starts. Once the last of those reads has been answered, each
stream sends the rest of its begun packet and drops the rest of its buffered data within
1 + 2 x 96 + D cycles in which its ``tready`` is high, where D is the stream's buffer
depth in beats (257 cycles for REs and 225 for channel matrices), and the flush ends in
the next cycle. Ingest pops both streams in every cycle of its flush, so their ``tready``
is high from the second cycle of the flush on. The aborted job's input ends when the flush
ends, so its completion record, and with it the release of its slot and job ID, follows
the last read that the DMA had issued for it. No beat of an aborted job can therefore
reach a later job, even one that reuses its job ID. The groups of the job that hold a
context are written as the Abort section gives, and no burst is left half sent on any
channel.

An abort is too late once the write address of the job's last status block has been
issued, and takes effect while the job's last group has no read issued. In between,
either outcome can occur, and ABORT_STATUS.FOUND tells which.

The DMA does not read ahead across jobs: the reads of a job start when ingest starts it,
which is when the previous job's input has ended. A job therefore runs below one RE every
8 cycles unless it has enough groups to hide one read latency and the write of its last
status block.

Registers
---------

========= ================= ====== ================================================================
Offset    Name              Access Fields
========= ================= ====== ================================================================
0x000     ID                RO     0x504D4401
0x004     BUILD             RO     3:0 NR, 7:4 maximum layers, 10:8 slots, 15:12 log2 of the contexts, 16 CPE
0x008     CTRL              RW     0 KBEST_CLK_FORCE, 1 RING_ENABLE (CPE)
0x00C     STATUS            RW     0 SUBMIT_OVERFLOW (sticky, write 1 to clear), 6:4 slots in use (RO),
                                   12 ingest busy (RO), set while a started job's input is not finished
0x010     IRQ_ENABLE        RW     0 COMPLETION, 1 FAULT, 2 RING_HALT, 3 SUBMIT_OVERFLOW
0x014     IRQ_STATUS        RO     0 COMPLETION (FIFO not empty), 1 FAULT, 2 RING_HALT,
                                   3 SUBMIT_OVERFLOW
0x018     IRQ_CLEAR         WO     write 1 clears the sticky causes 1 to 3
0x01C     VERSION           RO     7:0 minor release (0), 15:8 major release (1)
0x020     JOB_WORD0-15      RW     Descriptor staging image, sixteen words at 0x020 to 0x05C
0x060     JOB_SUBMIT        WO     write with bit 0 set submits the staged descriptor
0x064     ABORT             WO     7:0 job ID to abort
0x068     ABORT_STATUS      RO     0 DONE, 1 FOUND, 15:8 job ID
0x070     COMPLETION        RO     read pops: 0 VALID, 7:4 code, 15:8 job ID, 31:16 bad groups
0x074     COMPLETION_LEVEL  RO     2:0 records in the completion FIFO
0x080     FAULT_CAPTURE     RW     0 VALID (write 1 to clear), 7:4 code, 15:8 job ID, 31:16 group
0x0C0     FAULT_COUNT0-15   RW     15:0 count of fault code n at 0x0C0 + 4n, saturating, write clears
0x100     STAT_GROUPS_LMMSE RO     32-bit count of OK groups detected by LMMSE
0x104     STAT_GROUPS_KBEST RO     32-bit count of OK groups detected by K-best
0x108     STAT_RES          RO     32-bit count of REs of every group whose status left the block
0x10C     STAT_JOBS         RO     32-bit count of completion records pushed
0x110     STAT_CLEAR        WO     write 1 clears the four statistics counters
0x200     THRESHOLD         RW     bank b, modulation m, bucket u: byte at 0x200 + 0x20 b + 8 m + u
0x300     LABEL             RW     bank b, modulation m: axis labels at 0x300 + 0x20 b + 8 m,
                                   bit map at 0x304 + 0x20 b + 8 m
0x400     RING_BASE_LO      RW     CPE: 31:6 ring base address bits
0x404     RING_BASE_HI      RW     CPE: ring base address 63:32
0x408     RING_SIZE         RW     CPE: 8:0 entries
0x40C     RING_HEAD         RO     CPE: 8:0 next entry the DMA reads
0x410     RING_TAIL         RW     CPE: 8:0 next entry firmware fills
0x414     RING_CTRL         RW     CPE: 0 HALTED (write 1 to clear), 1 BUSY (RO)
========= ================= ====== ================================================================

The CPE ring registers read zero and return ``pslverr`` in the handset. The THRESHOLD and
LABEL words of modulation 3 are unmapped (0x218 to 0x21F, 0x238 to 0x23F, 0x318, 0x31C,
0x338 and 0x33C) and return ``pslverr``.

Register details
~~~~~~~~~~~~~~~~

JOB_SUBMIT copies the sixteen staging words into a free slot. With no free slot the write
returns ``pslverr``, sets STATUS.SUBMIT_OVERFLOW and changes nothing else. The staging
words keep their values after a submit, so firmware rewrites only the fields that change.

COMPLETION pops the oldest record when it is read and the FIFO is not empty. Reading it
empty returns zero and pops nothing. A pop and a push in the same cycle both take effect.
A record pushed in the cycle of a read is returned by a later read.

ABORT_STATUS.DONE is set in the cycle after the ABORT write and FOUND tells whether the
abort took effect. A new ABORT write replaces the previous status.

Command and write-1-to-clear bits (JOB_SUBMIT, ABORT, STATUS bit 0, IRQ_CLEAR,
FAULT_CAPTURE bit 0, STAT_CLEAR, RING_CTRL) act only when ``pstrb[0]`` is set, and a
FAULT_COUNT write clears its counter when ``pstrb[1:0]`` is not zero. Reads of write-only
registers return zero and writes to read-only registers are ignored, both without
``pslverr``.

FAULT_CAPTURE is loaded by the first fault while VALID is clear. Of several faults in one
cycle, the lowest fault code is captured, and among equal codes the first source in the
order job queue, ingest, QRD, DMA. Clearing VALID zeroes the register, and a fault in the
cycle of the clear is captured. Every fault increments its counter, and a counter written
in the cycle of an increment reads zero afterwards.

IRQ_STATUS.FAULT is set by every fault and IRQ_STATUS.SUBMIT_OVERFLOW by a refused submit.
When a cause is set and cleared in the same cycle it stays set. STATUS.SUBMIT_OVERFLOW and
IRQ_STATUS.SUBMIT_OVERFLOW are separate bits, and so are FAULT_CAPTURE.VALID and
IRQ_STATUS.FAULT. Each is cleared only through its own register (STATUS, IRQ_CLEAR or
FAULT_CAPTURE). ``irq`` is high when any
bit of IRQ_STATUS is set together with the same bit of IRQ_ENABLE. It is registered, so it
follows IRQ_STATUS and IRQ_ENABLE one cycle later, and it is low from the first cycle of
reset.

The statistics counters wrap, and STAT_CLEAR wins over an increment in the same cycle.
STAT_RES counts the REs of every group whose status beat left, MALFORMED and ABORTED groups
included.

Thresholds are bytes in the selection metric's format (unsigned, 3 fraction bits). Each
modulation has eight bucket bytes. A group is detected by LMMSE in automatic mode when its
spread metric S is at or below the threshold of its job's bank, its modulation and the
bucket of its margin metric M. The metrics are defined in the arithmetic specification.

A bit-label entry describes one modulation. The axis-label word holds one nibble per PAM
level, level 0 (most negative) in bits 3:0, whose low bits give that level's axis bits
(bit 0 is axis bit 0). The bit-map word holds one nibble per symbol bit b, in bits
4b+3 to 4b: bit 2 is the axis (0 real, 1 imaginary) and bits 1:0 the axis bit index. Only
the first PAM-levels nibbles and the first Q nibbles are used. Bits 31:24 of the bit-map
word read zero, and the axis-label word keeps all 32 bits. Firmware must load axis
labels that give every axis bit both values, and a bit map that names axis bits below Q/2.
Other tables give bounded LLRs whose values are not specified.

Tables may be written at any time. A group reads its threshold once, as it passes the
selector after its QRD, and its bit labels once, when its parameters are made ready.
A write to a bank that a group has not yet read is used by that group, so firmware that
needs a clean change writes the bank that no queued job names and submits jobs that name
it afterwards.

Requests that meet
~~~~~~~~~~~~~~~~~~

======================================== ==============================================================
Case                                     Outcome
======================================== ==============================================================
Submit with every slot taken             ``pslverr``, SUBMIT_OVERFLOW set, nothing else changes
Submit and completion pop in one cycle   Impossible on APB, one access at a time
Completion push and pop in one cycle     Both take effect
Abort and the job's last status beat     The beat leaves with its own status, abort reported not found
Table write and a group reading it       The group reads the old or new value, the order is free
Interrupt cause set and cleared together The cause stays set
Fault counter increment and write        The counter reads zero afterwards
Two faults in one cycle                  Both counted, the lower code captured
Descriptor with the ID of a held slot    Rejected as DESC_DUP_ID
Aborted job's ID reused, packet queued   Handset: the packet is classified against the new job by its
                                         header (see Abort). CPE: impossible, the flush drops it first
JOB_SUBMIT and a ring descriptor (CPE)   The APB submit is entered first, the ring descriptor later
Waiting ring descriptor meets a pop      Validated when it enters, after the pop, so the ID of the
                                         popped job is no duplicate
ABORT and a ring descriptor (CPE)        The abort is judged first, the descriptor enters 2 or more cycles after it
RING_TAIL write during a descriptor read The read completes, the new tail is used from the next cycle
HALTED cleared as a fetch error halts    The ring stays halted
Abort and the last status block response Too late, as the job's last status beat is still offered
======================================== ==============================================================
