Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan, and a second review of the plan followed. The CPE DMA and the
status relay between the core and the DMA changed the architecture, so they were reviewed
the same way from the specification and the microarchitecture notes. Each finding below
gives the failing case, its severity, the fix in the design and the test or run that
covers it.

Architecture review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR1
     - Handset, 12-RE groups, G0 K-best then G1 and G2 LMMSE. G2 reaches the packer
       before G0's last RE, and per-detector parameter registers chosen by parity let
       G2's parameters overwrite G0's. Output backpressure does the same with one
       detector.
     - high
     - Every RE carries its group's context index, and every RE-path unit finds its
       parameters by that index. A context is freed only after its status beat has
       left.
     - ``test_top_hs[kbest_mixed_backpressure]`` (both detectors in one job at minimum group size under a long stall) and ``test_top_hs[long_backpressure]``; ``test_pack`` detectors_overtake_in_the_reorder_buffer
   * - DR2
     - Back-to-back jobs with falling K, modulation or layer count: a later RE gains
       cycles at sorted or bypassed levels and reaches a sorter engine still in use.
     - high
     - Fixed level latency within a speed class, so that the RE interval alone keeps
       every sorter engine free (the n-th K-best RE uses engine n modulo the engine
       count), and a drain of the K-best path at the RE issue when K falls from above 8
       to 8 or less.
     - ``test_top_hs[kbest_k_sequence]`` (K 16, 8, 4, 1 with 64-QAM to QPSK and 4 to 1 layers); ``test_kbest`` back_to_back_class_changes; ``engine_free_at_load`` in ``pmd_kbest_sorter_checker``, which fails when an engine is loaded while busy
   * - DR3
     - K-best scale including the gain while the packer applies it again, and a missing
       counter-hypothesis scaled by a gain below one.
     - medium
     - K-best scale 1/(Es sigma_e^2), the gain applied once in the packer, and missing
       hypotheses forced to the clip after the gain.
     - ``test_pack`` missing_hypothesis_with_gain_below_one; ``test_llr_slope`` (both detectors' unclipped 4x4 LLRs against the float max-log LLRs, slope within 5 % of one) and ``test_llr_scale`` (both builds against the float max-log LLRs times the gain, median ratio within 0.3 dB of one, at gains 1 and 8); the RTL equals the model bit for bit in ``test_top_hs[random_*]``
   * - DR4
     - y shifted by the exponent of H saturates for most REs at 16-QAM and above.
     - medium
     - y carries 4 guard bits (handset) or 5 (CPE) above the full scale of H, and the
       overflows that remain are counted.
     - ``test_top_hs[y_overflow]``; ``make accuracy`` at 64-QAM in both builds
   * - DR5
     - A reorder buffer sized from the latency difference of the two detectors throttles
       a K-best-only job.
     - medium
     - Size from the slowest issue-to-drain latency over the fastest interval, plus
       credit return and output slack.
     - ``test_top_hs[throughput_kbest8]``, ``[throughput_64qam]``, ``[throughput_kbest16]`` and ``[throughput_kbest16_then_lmmse]`` (an LMMSE job at 4 cycles per RE straight after a K=16 job)
   * - DR6
     - A queued job that is aborted or rejected leaves the queue while its packets still
       arrive, so the next job's groups are taken as malformed.
     - high
     - Rejected and aborted jobs keep their place as placeholders, a descriptor whose ID
       is held in a slot is rejected, and packets are matched to jobs by ID.
     - ``test_top_hs[queued_job_aborted]``, ``[queued_job_rejected]``, ``[duplicate_job_id]``, ``[malformed_resync]``, ``[aborted_id_reused_packet_queued]`` (a late packet of an aborted job matched by its header to the job that reuses the ID, as Abort in the interface specification states); ``test_ingest`` resync_cases
   * - DR7
     - CPE completion raised before a late write error response on the last LLR burst,
       and a descriptor-fetch error with no job to complete.
     - high
     - Status after the group's write responses, completion after the last one, and a
       fetch error halts the ring with its own interrupt cause.
     - ``test_top_cpe[completion_after_last_response]`` (no record or interrupt while the last status block's response is held, and a late error on the last LLR burst completes BUS_ERROR), ``[descriptor_read_error]``, ``[write_errors]``, ``[halted_clear_meets_fetch_error]``; the port monitor checks every status block against the responses of every LLR line of its group, with the probe ``test_status_order_checker_fires`` in ``test_cpe_txn``, which feeds it a status block before the group's last LLR burst
   * - DR8
     - A soft reset in mid-packet drops a stream handshake and leaves bursts unfinished.
     - high
     - One reset for the whole block, recovery from a stuck job by abort.
     - ``test_top_hs[reset_mid_traffic]``, ``test_top_cpe[reset_mid_traffic]`` (read and write bursts outstanding); ``test_top_hs[abort_all_then_clean]`` (the running and the queued job aborted with the LLR stream stalled, then a clean job bit-exact); ``test_regs`` reset_first_access_and_mid_traffic; ``test_ingest`` reset_mid_packet
   * - DR9
     - Abort by slot hits a refilled slot, an abort at the last status beat gives two
       outcomes, and a submit that waits for a free slot deadlocks the CPU.
     - medium
     - Abort by job ID, effective only before the last status beat leaves; a submit with
       no free slot returns PSLVERR and sets a sticky bit; the completion FIFO is as deep
       as the slots.
     - ``test_top_hs[submit_overflow]``, ``[meet_abort_last_status]`` (abort while the last status beat is offered and in the cycle of its handshake); ``test_job_queue`` abort_cases (before, at and after the last status beat) and full_queue_refuses_submit; ``make formal`` (``pmd_job_queue.handset``, ``pmd_job_queue.cpe``)
   * - DR10
     - A fault found at ingest reaches its in-order status word after more than 2,000
       cycles.
     - high
     - Every fault is captured when it is detected, with per-code counters and an
       interrupt cause. The CPE DMA reads a group's channel only once the RE buffer can
       take the group's REs, so a channel is never held behind REs on its way to the QRD,
       and only while fewer than two channels are on their way to the QRD.
     - ``test_top_hs[fault_capture_latency]`` (every code from DESC_FIELD to INPUT_SAT, on
       LMMSE groups of 4 RBs), ``[fault_capture_abort]`` (ABORTED),
       ``test_top_cpe[fault_capture_latency]`` (BUS_ERROR and RING_FETCH), ``test_top_cpe[fault_capture_y_overflow]``, and
       ``test_top_cpe[fault_capture_rank_deficient]`` (1,657 cycles from the group's last
       beat and 1,753 from the channel's, with the channel read held for RE buffer room);
       ``test_dma_read`` channel_paced. With 2-RB groups at K=8,
       ``test_top_cpe[fault_capture_rank_deficient_2rb]`` measured 2,055 cycles from the
       channel's last beat until the channel reads were paced to the QRD (CB1), and
       measures 1,803 from there and 1,755 from the group's last beat since. The worst
       points of ``make rank-sweep`` from the group's last beat:
       ``test_top_cpe[fault_capture_rank_deficient_worst]`` (1,775) and
       ``test_top_hs[fault_capture_rank_deficient_worst]`` (630). Both tops'
       ``[fault_capture_rank_deficient_re_held]`` hold the singular group's REs back for
       6,000 cycles after its channel
   * - DR11
     - Two CORDIC micro-rotations per stage miss the clock, and a chained column step at
       one per stage exceeds the group period.
     - medium
     - One micro-rotation per stage, rotations ordered as a tree, and a QRD stage that
       holds several groups.
     - ``test_qrd`` back_to_back_interval (40 and 144 cycles against 48 and 192); the
       layout of one QRD tree level, routed with positive setup slack at both corners
       (``make pnr SYNTH_TOP=pmd_qrd_level_syn``, results document, Layout). No result of
       a synthesis of the whole QRD is recorded.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - SR1
     - A packet with an unknown job ID ends the running job early and then every queued
       job, because each is ended by a packet that is not its own.
     - high
     - Only a packet of a job queued behind the running one ends it early. Any other
       foreign packet is dropped as stray, and missing groups are found from the group
       index.
     - ``test_top_hs[stray_packet]``, ``[surplus_packet]``; ``test_ingest`` resync_cases
   * - SR2
     - A rejected or aborted last job waits for a packet of another job to retire, so it
       never completes, and four of them block every submit.
     - high
     - Placeholders complete in order without waiting for any packet, packets whose ID is
       in no slot are dropped, and an ID held in a slot cannot be reused.
     - ``test_top_hs[last_job_without_groups]``, ``[placeholders_then_submit]``, ``[abort_started_idle]``, ``[abort_all_then_clean]``
   * - SR3
     - The shared exponent taken from H alone lets sigma_e overflow in a deep fade, so a
       noise-only group is weighted as data.
     - medium
     - The exponent is taken from the larger of the largest channel component and sigma.
     - ``test_fixed`` test_deep_fade_exponent_follows_sigma; ``test_ingest`` random_jobs against the model's normalize()
   * - SR4
     - A zero-energy layer searched last lets one parent fill the K-best list, so its bits
       and those of the other layers lack counter-hypotheses and are clipped.
     - medium
     - The levels of a zero-energy layer keep one child per parent with the PED
       unchanged, and the layer's LLRs are zero from both detectors.
     - ``test_kbest`` zero_energy_layers; ``test_top_cpe[zero_energy_layer]``, whose second job
       is K-best (K=9, 2 layers, sigma zero), and ``test_top_hs[zero_energy_layer]``, whose
       jobs are both LMMSE. Both check on the output that the zero layer's LLRs are zero.
   * - SR5
     - After an abort the groups of the job that hold contexts get no status beat, so
       their contexts are never freed and the block hangs after a few aborts.
     - high
     - Every group of an aborted job that holds a context sends one ABORTED status beat
       in order and frees its context. Groups not yet read send nothing.
     - ``test_top_hs[abort_running]``, ``[abort_all_then_clean]``

CPE DMA review
--------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - CR1
     - A running job is aborted while the DMA has offered a header that ingest has not
       taken. Its record is popped and the job ID is submitted again. Ingest takes the
       stale header as AHEAD and waits for a packet that the DMA never sends, or mixes the
       stale data into the new job.
     - high
     - Ingest flushes both streams after a CPE abort until the DMA has completed every
       packet it began and received every read it issued. The aborted job's input ends
       with the flush, so its record, slot and job ID follow the DMA's last read.
     - ``test_ingest`` abort_flush. ``test_top_cpe[abort_flush_channel_packet]``,
       ``[abort_flush_re_packet]`` and ``[abort_flush_between_groups]`` abort with read
       data held (each with the ID reused and with another ID), but ingest had taken
       every begun header by then, so they do not reach the failing case (see Known
       issues in the README)
   * - CR2
     - CPE, 4-RB LMMSE group whose only overflowing received sample is in RE 47. The RE
       issue raises INPUT_SAT at least 2,192 cycles after the sample was accepted (2,568
       with K above 8).
     - medium
     - Ingest raises the overflow fault once it holds the group's exponent and all its
       REs, with the RE issue's exact overflow condition. The RE issue raises no fault.
     - ``test_top_cpe[fault_capture_y_overflow]`` (121 cycles from the sample's R beat), ``test_top_hs[fault_capture_y_overflow]``;
       ``test_ingest`` overflow_fault_timing
   * - CR3
     - Reset with bursts in flight and an interconnect that is not reset: W beats owed on
       an old burst and late responses are matched to new requests.
     - medium
     - The specification requires the interconnect and the memory to share the reset and
       no response to a request from before the reset to arrive after it.
     - ``test_top_cpe[reset_mid_traffic]``. Its memory is not reset in full: it drops the
       write bursts it holds at the reset but still returns the responses already due, which
       the block takes after the reset. The case fails unless at least one of them arrives
       after the reset (2 at its seed, with 1 read and 1 write burst outstanding at the reset),
       and it checks that ``rready`` and ``bready`` are low in reset. It starts its next job
       only once the last of them is in, so it never has a late response meet a new request,
       the case that the specification rules out.
   * - CR4
     - Firmware moves the ring with a descriptor read in flight. The read enters after
       RING_TAIL was set equal to RING_HEAD, and the ring then counts 15 unwritten entries.
     - medium
     - RING_CTRL.BUSY shows a read in flight or a descriptor waiting for a slot, and the
       specification gives the order of the move.
     - ``test_top_cpe[ring_busy]``, ``[ring_move]``
   * - CR5
     - RING_HEAD is out of range after RING_SIZE shrinks, and two readings of the ring
       arithmetic fetch once or about 225 times.
     - medium
     - A write of RING_BASE_LO, RING_BASE_HI or RING_SIZE sets RING_HEAD to zero.
     - ``test_top_cpe[ring_move]``; ``test_regs`` ring_head_clear; ``test_dma_read``
       ring_head_clear
   * - CR6
     - The write engine would hang if a group closed on its status beat's handshake,
       because the job's last status beat is taken only after its status block is in
       memory.
     - medium
     - A group closes when its status beat is offered (Microarchitecture, CPE DMA write
       engine).
     - ``test_dma_write`` held_responses and llr_layout; ``test_top_cpe[random_*]``, each of
       which fails unless one of its jobs ends in a group whose count of 128-bit LLR words is
       not a multiple of 16 (3, 2 and 3 of the 3 jobs of the QPSK, 16-QAM and 64-QAM cases
       at their seeds)
   * - CR7
     - Back-to-back one-group jobs of 8 layers, 64-QAM and 2 RBs run below one RE every 8
       cycles, because the DMA does not read ahead across jobs and holds the last status
       beat.
     - low
     - None in the design. The specification states that a job needs enough groups to
       hide one read latency and its last status block write. The throughput target is
       measured over a full job.
     - ``test_top_cpe[throughput_lmmse]``, ``[throughput_kbest8]``, ``[throughput_kbest16]``
   * - CR8
     - A ring descriptor that waits for a slot is validated either at fetch or at entry,
       which decides DESC_DUP_ID against a job popped in between.
     - low
     - Ring descriptors are validated when they enter a slot, and the capture bound runs
       from that cycle.
     - ``test_top_cpe[ring_duplicate_popped]`` (the job with the descriptor's ID popped
       before, in and after the cycle in which the fetched descriptor is offered, and the
       descriptor then entered as a clean job), ``[ring_malformed_descriptor]``,
       ``[submit_meets_ring]``
   * - CR9
     - HALTED is cleared between a failed descriptor beat and the read's last beat, and a
       new read could take the old read's remaining beats.
     - low
     - The ring halts at the failed read's last beat, and RING_CTRL.BUSY stays set until
       HALTED shows.
     - ``test_top_cpe[descriptor_read_error]``, ``[halted_clear_meets_fetch_error]``;
       ``test_dma_read`` ring_read_error; ``a_busy_ends`` in ``pmd_dma_ring_checker``
   * - CR10
     - A read error on data drained after an abort may or may not raise BUS_ERROR.
     - low
     - It raises BUS_ERROR, and no group carries it.
     - ``test_top_cpe[abort_drained_read_error]``
   * - CR11
     - An OK group whose status block write fails may or may not count in
       STAT_GROUPS_LMMSE.
     - low
     - The counters use the code the group is retired with, BUS_ERROR here.
     - ``test_top_cpe[write_errors]``

Area and timing changes
-----------------------

The area cuts of the K-best unit and the change to the QRD's output handshake made after
the first full-top synthesis were reviewed afterwards from their diffs and the
microarchitecture document, in the same way. So were the later changes that drive the
wide nets from flops (the K-best clock-gate enable, the per-unit parameter store enables,
the stages that take a group only when empty and the packer's registered read), the
layer count and modulation in the RE tag, and the QRD row-store read kept off in reset.
That review read the RTL diffs and worked the cases through by hand, and nothing was
simulated for it. It found no case of corrupt data, hang or wrong LLR, and the rows from
AR5 on are what it found.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - AR1
     - A K-best lane takes an RE 8 cycles after the previous one, the fastest that the
       RE interval allows. The expander stages load their settings as the first parent
       of an RE passes, and the output register takes the last of them in the cycle in
       which the next RE overwrites the lane's settings. One more pipeline stage would
       give the old RE's parents the new settings.
     - low
     - None needed at today's depth. A bound assertion fails when a lane starts while its
       previous first parent is still loading the stages.
     - ``lane_held_for_stages`` in ``pmd_kbest_expand_checker``, run by ``test_kbest`` and
       both top-level tests
   * - AR2
     - An RE of a context arrives after its information broadcast and before its
       parameters, while the zero-layer mask is not yet permuted in place.
     - low
     - The RE issue sends no RE of a group before its parameters. A K-best assertion now
       checks the same rule at the unit.
     - ``re_after_params`` in ``pmd_kbest_context_checker``; ``a_parameters_first`` in
       ``pmd_re_issue_checker``
   * - AR3
     - Header queues of 5 entries in the handset and 3 in the CPE. Every issue order of
       nine REs at the minimum gaps plus up to two idle cycles, fast REs before slow
       ones, fills exactly 5 and 3. Depths of 4 and 2 overwrite the first header one
       cycle before its read.
     - low
     - Depths kept at 5 and 3.
     - ``queue_bounded`` in ``pmd_kbest_checker``; ``test_kbest``, ``test_top_hs``,
       ``test_top_cpe``
   * - AR4
     - The CPE top's synthesis failed setup by 701.8 ps. The R inversion's filter state
       decided its input ready, the selector passed it on, and in the QRD it chose the
       read enable of all 104 row-store macros in the same cycle.
     - high
     - The QRD reads a finished group only into an empty output register, so the enable
       no longer depends on the ready. A group leaves the QRD at most every third cycle,
       because the read is decided a cycle ahead (RR1). The selector's two stages and the
       R inversion's three now also take a group only when empty, so the R inversion's
       ready reaches no other stage.
     - ``make synth SYNTH_TOP=pmd_top_cpe ABC_AREA=1 CORNERS=WC`` (+412.9 ps, run
       before the selector and R inversion changes, which the later full-top syntheses
       of the results document, Full tops, include); ``test_qrd`` back_to_back_interval; the take-when-empty assertions of
       ``pmd_select_checker`` and ``pmd_rinv_checker``
   * - AR5
     - The microarchitecture document allowed every parameter store enable to be
       registered once more on its way to its unit. For a lone K-best group the clock
       gate is open in the cycle of the broadcast and may close in the next, so a
       K-best or list LLR store enable one cycle later would either be lost or act at
       the next open edge, on the fields of a later group.
     - medium
     - The rule now allows the extra register only for units on the free-running clock.
       No store enable is registered again in the RTL.
     - ``a_open_for_param`` in ``pmd_kbest_gate_checker``; ``a_store_copies`` in
       ``pmd_rinv_checker``
   * - AR6
     - ``param.valid`` carries no keep attribute, so synthesis can merge it into one of
       the six kept store flops, and the gate's count and the R inversion's broadcast
       spacing then load that unit's enable net.
     - low
     - None needed, because these are a few loads. The Timing section says so.
     - None
   * - AR7
     - A lone K-best group opens the gate at the R inversion's input, 75 to 78 cycles in
       the handset and 273 to 280 in the CPE before its broadcast, while nothing in the
       gated domain works.
     - low
     - None yet. An enable from the R inversion's last filter state would shorten it.
       Listed in the README's known issues.
     - None
   * - AR8
     - The clock-gate text said that the gate closes in the cycle after an information
       broadcast, and the Timing table compared the R inversion's interval with the
       QRD's instead of the minimum group period.
     - low
     - Both texts corrected.
     - None

Release review
--------------

A code review of the release candidate read the RTL, the testbench and the documents
again. Each row gives the case it found and the test or run that now covers the fix. The
last row was found by the full-top synthesis that the review asked for.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RR1
     - The QRD's row-store read enable (``output_read``) was ANDed with the ``rst_n`` port,
       so that no macro was read at the first reset edge. That put the reset port into the
       data path of a net that drives 28 macros in the handset and 104 in the CPE. In the
       CPE netlist of the first flop map the paths through it missed setup by 121.8 ps
       from a flop and by 676.9 ps from ``rst_n`` before placement.
     - medium
     - The read decision is registered, one cycle ahead, so the read enable comes from a
       flop and ``rst_n`` reaches only the flops' synchronous resets. A read in a reset
       cycle is harmless, because every valid behind the row stores is reset at the same
       edge. A group leaves the QRD at most every third cycle, and its latency grew by one
       cycle.
     - ``test_qrd`` (all cases, ``reset_in_traffic`` with a group offered through the
       reset); ``test_top_hs`` and ``test_top_cpe``; ``make synth`` of both tops,
       where no path through the read enable misses setup, from a flop or from ``rst_n``
       (results document, Full tops)
   * - RR2
     - ``rst_n`` also gated four internal handshakes: the job start into ingest, the
       QRD normalizer's ready, the DMA write packer's group close and ready, and the DMA
       arbiter's read grants.
     - low
     - Removed. A transfer on these in a reset cycle reaches only state that is reset at
       the same edge. The terms at the block's ports stay, because the interface
       specification requires them from the first reset cycle, before any flop holds its
       reset value (Reset in the microarchitecture document).
     - ``test_ingest``, ``test_qrd``, ``test_dma_write``, ``test_dma_read``; ``make
       formal`` (DMA arbiter); both top-level suites
   * - RR3
     - No document said whether a RAM may hold control state that is read before it is
       written after reset.
     - low
     - The Storage section of the microarchitecture document states that no RAM does, and
       lists the ten ``pmd_ram_1r1w`` instances that were read for it. Valid bits, ready
       bits and counters are in reset flops. No unit uses ``pmd_ram_sp``.
     - The RAM checker and the reset monitor (verification document), the seed runs of
       RR5
   * - RR4
     - Ingest rounded sigma_e to an integer on the grid of the normalized channel, 3 to 15
       at high SNR, so every LLR of a group was scaled by up to 15 %, which an LDPC decoder
       and HARQ combining see directly. Two points of the LLR scale check missed it
       (median 0.904 and 0.910 against 0.933).
     - medium
     - sigma_e carries 6 fraction bits through the QRD's extension rows, the selector's
       margin, the R inversion's bias and LLR scale and the K-best scale (Arithmetic
       specification).
     - ``test_llr_scale`` (``test_sigma_e_precision_over_grid``, below 1 % at every point
       of the grid of both builds, and the two points that missed); ``make accuracy`` for
       both builds; both top-level suites bit-exact
   * - RR5
     - The RAM checker judged a read that met a write in every cycle, reset included, so
       ``test_top_cpe[lmmse_then_kbest16]`` failed at ``PMD_SEED=22`` and ``30`` on a read
       whose data the design discards.
     - low
     - The checker and the reset monitor take the unit's own reset through a bound
       ``pmd_unit_reset`` and judge reads only out of reset. The RAM wrappers keep their
       ports.
     - ``test_ram`` (``test_ram_1r1w_checker_skips_reset``); ``[lmmse_then_kbest16]`` of
       both tops at seeds 1 to 18, 22 and 30
   * - RR6
     - The top-level tests bound the checkers only if ``dv/sva/pmd_sva.f`` existed, so a
       missing list would have run every RTL test with no assertion.
     - medium
     - A missing list fails the RTL build. Only ``make gate`` leaves the checkers out, by
       ``PMD_WITHOUT_CHECKERS=1``, and the runner refuses that switch on an RTL build.
     - Top-level test with the list renamed in a scratch copy (fails at once)
   * - RR7
     - Found by the full-top synthesis with the current flop map. The R inversion and the
       QRD normalizer zeroed the captured entries outside the job's layers by assigning
       zero under their capture enables. Synthesis took each of these flops as a reset
       that acts only while enabled (1,256 in the handset R inversion, 2,304 in the CPE
       normalizer), and the map's AND at D put shared terms with hundreds of loads behind
       the enable. Before placement the handset missed setup at the slow corner by 315.3 ps
       in the R inversion, and the CPE by 1,158.4 ps in the normalizer, at 1,152
       endpoints and nowhere else.
     - medium
     - Both mask the entries (an AND with the in-layer flag) instead, so they map as plain
       enabled flops. Their values are unchanged.
     - ``test_rinv``, ``test_qrd``, both top-level suites; ``make synth
       SYNTH_TOP=pmd_top_hs`` with the R inversion fixed (+464.1 ps); ``make synth
       SYNTH_TOP=pmd_qrd_norm SYNTH_PARAMS="NR 8 NT_MAX 8"`` (the CPE's size), -283.1 ps before and +394.4 ps after the
       normalizer fix; ``make synth SYNTH_TOP=pmd_top_cpe`` with it, +409.8 ps at the slow
       corner (RTL before the latches at the RAM macro inputs), and +183.3 ps in the
       release netlist (results document, Full tops)

Physical design
---------------

This finding came from the failed layouts of the QRD row store, whose reports were read
step by step, and from timing one clock-tree snapshot under each port model.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PD1
     - The block constraints timed every port from the ideal clock at the clock port.
       After clock-tree synthesis the flops behind the ports see 135 to 301 ps of tree,
       so every input flop of a block laid out alone missed hold by its insertion delay,
       and the hold repair of the row store ran out of buffers in clock-tree synthesis.
     - medium
     - The ports are timed from the clock pin of one register of the block
       (``-reference_pin`` in ``syn/constraints.sdc``), because the neighbouring units'
       registers are on the same tree (Port constraints in the microarchitecture
       document). A virtual clock with a fixed latency was rejected, because one figure
       cannot follow both corners.
     - ``make pnr SYNTH_TOP=pmd_ram_1r1w_syn SYNTH_PARAMS="DEPTH 32 WIDTH 579"
       SYNTH_NAME=pmd_qrd_rows`` (routed, clean after PD2); ``make pnr
       SYNTH_TOP=pmd_clock_gate_syn``; ``make pnr SYNTH_TOP=pmd_ram_1r1w``
   * - PD2
     - With its ports timed as in PD1, the routed QRD row store still missed hold by up to
       5.9 ps at 25 macro write-data pins at the fast corner. The macros ask for 50 ps of
       hold, their clock arrived 10.8 ps after that of the launching flops, and the hold
       repair runs on estimated parasitics, the last time after global routing.
     - medium
     - ``pmd_ram_1r1w`` drives every macro input from a latch that is open while the clock
       is low, so the inputs move only after the falling edge (Timing in the
       microarchitecture document). Read latency and ports are unchanged.
     - ``make pnr`` of the QRD row store (+32.0 ps hold at the fast corner, no hold
       buffer), ``test_ram``, the unit tests of every RAM user, both top-level suites and
       ``make elab``

Channel read hold
-----------------

The CPE DMA holds a group's channel read until ingest's RE buffer can take the group's RE
packet and every RE beat before it (DMA read order in the interface specification). This
change was reviewed from its diff and the RTL of ``pmd_dma_read``, ``pmd_dma_stream``,
``pmd_ingest``, ``pmd_ingest_skid`` and ``pmd_re_issue``, and the cases below were worked
through by hand. The review found no failing case, so the row gives what was worked and
what now covers the rule.

A later change also holds a channel packet's first burst while two channels are on their
way to the QRD (CPE DMA read side in the microarchitecture document). It was reviewed from
its diff and the RTL of ``pmd_dma_read``, ``pmd_dma_stream``, ``pmd_ingest`` and
``pmd_normalize``, the cases of HR2 were worked through by hand, and the runs that the row
names were made for it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - HR1
     - None found. A channel waits for 27 free REs with 2-RB groups and 51 with 4-RB
       groups, plus one RE for every two beats that the RE stream has requested and not yet
       read out of its buffer (up to 32 REs). The worked cases were the room exactly at
       that threshold, an abort while a channel waits, a reset in mid-traffic, a job of one
       group, a job's last group followed by the next job's first channel, MALFORMED and
       BUS_ERROR groups, and an RE packet of a 4-RB group held in part by the RE stream. A MALFORMED group drops its
       REs and a BUS_ERROR group writes them and rolls them back at close, so neither
       takes room it was not given. An abort or a reset leaves nothing of the waiting group
       read, and the room resets to zero, which only holds the reads for a cycle. No
       deadlock is possible, because a waiting channel needs at most 83 free REs, and every
       RE in the buffer or on its way belongs to an earlier group, whose channel has been
       read and which leaves the buffer without the waiting one. The hold removes only the
       wait for RE buffer room. A channel that is read ahead still queues behind earlier
       groups on its way to the QRD, which ``[fault_capture_rank_deficient_2rb]`` measured
       (DR10) until the channel count of HR2 and CB1.
     - none
     - None needed. Beats held by neither count are at most 7 stream beats, which are the
       3 lanes of a part-written RE, 2 in ingest's input buffer and 2 in the stream's output
       register. The room, a cycle old, is one RE short only just after an RE is completed,
       and then no RE is part written and the input buffer holds one beat at most. A spare
       of 2 REs covers both cases, so the 3 of the RTL leave one RE of margin.
     - ``a_re_payload_room`` in ``pmd_re_room_checker``, bound to ingest in both top-level
       builds and judged in the CPE only, run by ``test_top_cpe``; ``test_dma_read``
       channel_paced; ``test_top_cpe[re_room_threshold_in_flight]``, which holds a channel
       read while the room meets the compare without spare REs by 1 buffer beat, with 6
       stream beats in flight and no RE read out. Deliberate test bugs on scratch copies:
       with a spare of 0 the assertion fails in ``[re_room_threshold_in_flight]``, and with
       spares of 1 and 2 that case passes (README, Known issues).
       ``[abort_held_re_buffer_full]`` and ``[fault_capture_rank_deficient]`` pass with all
       three spares. A copy whose compare left out the RE stream's beats failed the
       assertion in ``[abort_held_re_buffer_full]`` and ``[abort_held_unissued_reads]``, on
       the RTL before the channel count rule (DMA_CHANNELS_AHEAD).
   * - HR2
     - None found. A channel packet's first burst waits while the channel stream's packets
       queued or being sent plus ``channels_held``, a cycle old, are 2 or more. The worked
       cases were the sum at exactly 2 (2 + 0, 1 + 1 and 0 + 2), an abort while a channel
       waits on the count, a reset in mid-traffic, a job of one group, the next job's first
       channel behind a job's last group, MALFORMED and BUS_ERROR groups, stray packets and
       deadlock. A group counts from its first burst's issue until the QRD takes its offer
       with no cycle uncounted. ``channels_held`` shows the open group one cycle after
       ingest takes the header, and ingest's two-beat input buffer takes the last of the
       four or more payload beats three cycles after it at the earliest. The close and the
       offer each hand the group on at one edge. A packet still being sent into its open
       group counts twice, which only delays the next read. An abort leaves the waiting
       channel unread and empties the stream's queue, and ingest lets a group at the
       normalizer through, so the next job's first channel waits at most until the QRD
       takes one of the groups still ahead of it. A reset clears the stream's
       count and ``channels_held`` with the rest of the DMA and ingest, which share it.
       When a job's last group closes, which for a job of one group is its only group,
       ingest starts the next job with at most the normalizer's group and one offer
       counted, and that job's first channel waits until the QRD takes the offer. MALFORMED
       and BUS_ERROR groups count while open and at the normalizer until they get a
       context, never as an offer, and a packet that ingest drops counts until its last
       beat, which is dropped without waiting. The DMA sends only the running job's
       packets in group order, and a stray packet would count only until ingest drops it
       with no group open. No deadlock is possible, because the count holds only a first
       channel burst. Every counted channel has that burst issued, its later bursts and its
       group's RE bursts are not held by the count, and it moves through the stream,
       ingest, the normalizer and the offer on its own group's RE packet, the normalizer's
       bank, a free context and the QRD's ready, none of which waits for a later group's
       read.
     - none
     - None needed in the design. The context case of the ``abort_held`` tests now
       expects what the count makes, as the last column gives.
     - ``test_dma_read`` channel_count checks each first channel burst cycle by cycle
       against the count that the testbench rebuilds from the AR channel, the channel sink
       and ``channels_held``, with sums of 2 and 3, RE bursts and the second burst of a
       channel packet split at a 4 KB page issued at the limit, and a job aborted while its
       first channel waits. ``a_channel_count`` and ``a_channel_packets`` in
       ``pmd_dma_read_burst_checker`` are proved with ``channels_held`` free (``make
       formal-task/pmd_dma_read.prove``) and run in every simulation of the read side. As
       deliberate test bugs in a scratch copy, a channel read without the count fails
       ``a_channel_count`` in channel_count and in the proof, and a stream count that
       drops a packet a cycle early fails ``a_channel_packets`` in both and the testbench's
       cycle check. With the checkers bound, ``test_top_cpe`` read_errors (BUS_ERROR
       groups), ring_wrap_size_1 (jobs of one group back to back), reset_mid_traffic,
       abort_flush_between_groups, abort_held_re_buffer_full, abort_held_unissued_reads,
       fault_capture_rank_deficient_2rb and the three throughput cases passed at their
       default seed. ``test_top_cpe[abort_held_context_wait]`` failed after this change at
       its own check that the RE stream is held inside a begun packet at the abort,
       because the group that waits for a context has been read whole and holds the count.
       The case now checks, as the two RE buffer cases do, that the job stops between
       groups with the next channel not read, and that all 32 contexts are held. MALFORMED
       groups and stray packets were worked by hand only.

Capture bound and CPE top-level cases
-------------------------------------

A code review of the block before the release found the three items below. The first is a
miss of the specification's fault capture bound and was fixed in the RTL. The other two
are gaps in the CPE top-level cases and were fixed in the testbench.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - CB1
     - CPE, 32 groups of 2 RBs, 8 layers, 64-QAM, K=8, singular channel in the last group.
       The DMA reads a 2-RB group in about 97 cycles while the QRD takes one every 144, so
       channels queue ahead of the QRD. RANK_DEFICIENT is captured 2,055 cycles after the
       R handshake of the channel's last beat, above the 2,000-cycle bound (DR10).
     - high
     - The DMA reads a group's channel only while fewer than ``DMA_CHANNELS_AHEAD`` (2)
       channels are on their way to the QRD. The count is the channel packets queued or
       being sent in its channel stream plus ``channels_held`` from ingest (microarchitecture
       document, CPE DMA read side). A channel then waits at most about two QRD intervals.
       The RE rate of every throughput case is unchanged.
     - ``test_top_cpe[fault_capture_rank_deficient_2rb]`` (1,803 cycles from the channel's
       last beat at read latency 8), ``[fault_capture_rank_deficient_worst]`` (1,775 from
       the group's last beat, the worst point of ``make rank-sweep RANK_BUILD=cpe``),
       ``[fault_capture_rank_deficient]``, ``[throughput_lmmse]``,
       ``[throughput_kbest8]``, ``[throughput_kbest16]``, ``test_dma_read``,
       ``a_channel_count`` in ``pmd_dma_read_burst_checker``
   * - CB2
     - CPE top: since the list LLR unit gained two stages, the K-best outputs reach the
       packer two cycles later against the LMMSE outputs, and no CPE case has both
       detectors write the reorder buffer in one cycle, the packer's hardest concurrency
       case. The cover point ``c_both_detectors_write`` had been moved to open.
     - medium
     - A case whose first two groups are a K-best and an LMMSE group 2 modulo 8 cycles
       apart at the RE issue, so that their outputs meet. The point is required again in
       ``pmd_top_cpe_tb``.
     - ``test_top_cpe[both_detectors_write]`` (21 cycles in which both write, LLRs and
       status equal to the model), ``make coverage``
   * - CB3
     - No CPE case uses the 3 spare REs of the channel read hold, so a copy of the DMA
       with no spare passes every case (HR1).
     - medium
     - A case that stalls the RE path, sizes its second job so that its last channel waits
       at the threshold with stream beats in flight and no RE read out, and checks the
       threshold from the DMA's own signals.
     - ``test_top_cpe[re_room_threshold_in_flight]``. Deliberate test bug on a scratch
       copy: with a spare of 0 ``a_re_payload_room`` fails it (HR1)

Reset length, known-issue marks and capture start
-------------------------------------------------

A code review of the release found the items below. The first was a fault in the bound
checkers, which are part of the delivered RTL, and was fixed there and covered by new
tests. The second was a hole in the test harness. The third was a bound in the interface
specification that the block cannot meet for any design, and the specification was
corrected.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RL1
     - Handset, K-best job of two 1-RB groups at full rate, ``rst_n`` low for exactly one
       cycle 515 cycles after the submit: ``a_close_after_last`` of
       ``pmd_kbest_gate_checker`` fails in the first cycle after reset. An LMMSE job reset
       for one cycle while the packer drains a group fails ``a_read_registered`` or
       ``a_rob_free_after_read`` of ``pmd_pack_checker``, in both builds. The default
       disable covers the reset cycle, but a look-back from the next cycle reads the values
       sampled before the reset. Resets of two cycles or more hid it.
     - medium
     - Every look-back in the checkers that can reach a reset edge takes ``rst_n`` as well,
       and the checkers' own history flops load ``rst_n`` with what they record. The RTL is
       unchanged.
     - ``test_top_hs[one_cycle_reset_kbest]``, ``[one_cycle_reset_lmmse]``,
       ``test_top_cpe[one_cycle_reset_kbest]``, ``[one_cycle_reset_lmmse]``. Each failed on
       the checkers before the fix and passes with the mended checkers. ``test_pack`` one_cycle_reset_in_drain failed on the earlier
       ``pmd_pack_checker`` in every build.
   * - RL2
     - A known-issue mark became an expected failure of any kind, so a wrong LLR, a lost
       record, a time-out or a checker failure in a marked case would pass ``make test``.
     - high
     - The figure check of a marked case raises ``pmd_sim.KnownShortfall`` as its last
       step, and the mark expects that type alone, so any other failure of the case fails
       the run.
     - ``test_top_cpe[throughput_kbest8_slow_read]`` on scratch copies, each with one
       planted fault: a negated LLR, a watchdog cut to 2,000 cycles, a write-burst checker
       bounded at one burst, a port monitor that raises, and a known excess of 0. Each
       copy failed the case
   * - RL3
     - Handset, one 1-RB LMMSE group at 2 layers with a singular channel, the RE packet
       stopped for 2,200 cycles after its first payload beat: RANK_DEFICIENT cannot be
       captured before the RE packet ends, more than 2,200 cycles after the channel's last
       beat. No design can judge a group's data
       before its whole input is in, so the bound as written, from the faulty input beat,
       cannot hold for data faults.
     - medium
     - The interface specification (Faults) times SIGMA_ZERO, RANK_DEFICIENT, ZERO_LAYER
       and INPUT_SAT from the last beat of the group's input.
     - The capture cases of both tops measure from that beat (Capture of a singular channel
       in the microarchitecture document)
