Results
=======

The block is built for one 425 MHz clock (a period of 2,353 ps) on ASAP7 with the stock
OpenROAD flow. Every run on this page uses the configuration in ``syn/config.mk`` and the
constraints in ``syn/constraints.sdc``, except where its Flop mapping column names an
earlier flop mapping or port constraint, and each row names the command that you run to
repeat it. Run times and memory were measured on a shared 8-core machine while other
builds ran. The figures of the simulations, the accuracy runs, the proofs, coverage and
mutants are in the README (Measured results).

Synthesis maps flops through ``syn/pmd_dff_map.v`` (Flop mapping in the microarchitecture
document). A run made before the map, or with an earlier version of it, is kept only where
no later run replaces it, and the Flop mapping column of each table names what the run
used:

- Map: the current ``syn/pmd_dff_map.v``.
- Second version: the map before it also named the enable flop types.
- First version: the map before it had the rules for a reset that acts only while enabled,
  so those flops (1,692 of them in the CPE job queue) went through ABC as with the flow's
  own mapping.
- Flow: the flow's own mapping, which puts each synchronous reset into the logic in front
  of its flop.

Synthesis of units
------------------

``make synth`` gives the cells, area and worst setup slack of a unit before placement, at
the slow corner and on data pins. A unit that has been laid out is given in the layout
table instead, because ``make pnr`` starts with the same synthesis. The rows that give
pins count the ports of the top that was synthesized.

.. list-table::
   :header-rows: 1
   :widths: 24 18 10 8 40

   * - Unit
     - Cells, macros, area
     - Worst setup slack
     - Flop mapping
     - Command
   * - ``pmd_ram_1r1w``, 512 x 64 on four fakeregfile 128x64
     - 518
     - +1,346 ps
     - Flow, RTL before the latches at the macro inputs
     - ``make synth SYNTH_TOP=pmd_ram_1r1w SYNTH_PARAMS="DEPTH 512 WIDTH 64"``
   * - ``pmd_ingest`` with ``pmd_re_issue`` (handset, ``DMA 0``), through its test top
     - 40,566 and 8 fakeregfile 128x64, 7,474 um^2, 1,222 pins
     - +828.4 ps
     - Map, RTL before the sigma precision change and the latches at the macro inputs
     - ``make synth SYNTH_TOP=pmd_ingest_tb SYNTH_PARAMS="DMA 0"
       SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_axis_if.sv rtl/pmd_abort_if.sv
       rtl/pmd_job_if.sv rtl/pmd_flush_if.sv rtl/pmd_qrd_in_if.sv
       rtl/pmd_grp_info_if.sv rtl/pmd_grp_param_if.sv rtl/pmd_release_if.sv
       rtl/pmd_fault_if.sv rtl/pmd_re_if.sv rtl/pmd_rebuf_if.sv
       rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv rtl/pmd_ingest_skid.sv
       rtl/pmd_ingest_fault.sv rtl/pmd_normalize.sv rtl/pmd_ingest.sv
       rtl/pmd_re_issue.sv dv/tests/unit/pmd_ingest_tb.sv"``
   * - K-best expander of level 0 (CPE), through the pin-limited wrapper
     - 35,093
     - +673.8 ps
     - Map
     - ``make synth SYNTH_TOP=pmd_kbest_expand_syn SYNTH_PARAMS="NT_MAX 8 RE_INTERVAL 8"
       SYNTH_NAME=pmd_kbest_expand_cpe`` with the files of its wrapper row (Layout
       wrappers)
   * - QRD output path into the selector (CPE), ``syn/pmd_qrd_select_syn.sv``
     - 71,769 and 104 macros
     - +637.6 ps, from a row-store macro's pivot bit to the metric stage
     - Map
     - ``make synth SYNTH_TOP=pmd_qrd_select_syn`` with the files of its wrapper row
   * - R inversion's own logic (CPE), ``syn/pmd_rinv_syn.sv``
     - 67,785
     - +482.4 ps, from ``prep_full`` to the prep registers
     - Map
     - ``make synth SYNTH_TOP=pmd_rinv_syn`` with the files of its wrapper row
   * - ``pmd_normalize`` (CPE), ``syn/pmd_normalize_syn.sv``
     - 52,551
     - +818.1 ps
     - Map
     - ``make synth SYNTH_TOP=pmd_normalize_syn`` with the files of its wrapper row

The ``pmd_ingest`` run is also of the RTL before ingest reported its RE buffer room to the
DMA, a register that drives no port of the handset test top. It may predate the reset rule
that took ``rst_n`` off ingest's job start ready (Reset in the microarchitecture document),
which removes one gate.

``pmd_dma`` has interface ports, so it is synthesized through a flat-port wrapper in
``syn/``, with the DMA files of ``rtl/pmd_cpe.f`` and the package and interfaces that they
use. Note that slang can take ``pmd_dma`` itself as the top
(``--allow-toplevel-iface-ports``), but it then gives every interface port its default
parameters, so the LLR stream's ``tuser`` shrinks to one bit and logic is lost.

Layout
------

The full design is far above 40,000 cells, so it is laid out unit by unit through the
stock flow, with the same configuration and constraints as synthesis, and two paths of the
CPE that are too large for this machine's memory are laid out at reduced sizes. A unit
is laid out through its unit test top or through a wrapper in ``syn/``, and each run names
the unit's sources and that top in ``SYNTH_FILES``, as the unit's test lists them. The test
tops have wide flat ports, so the pin count sets the die size. The port delays are timed
from the clock pin of one register of the block (Port constraints in the
microarchitecture document), except in the QRD tree level row.

.. list-table::
   :header-rows: 1
   :widths: 17 9 7 11 11 9 11 25

   * - Unit
     - Cells
     - Router DRC
     - Setup slack slow / fast
     - Hold slack slow / fast
     - Flop mapping
     - Run time, peak memory
     - Command
   * - ``pmd_select`` (handset)
     - 10,226 (13,351 placed)
     - 0, no unrouted net
     - +437.0 / +1,103.9 ps
     - +103.2 / +47.3 ps
     - Map
     - 30 min, 5.0 GB, two flow threads
     - ``make pnr FLOW_CORES=2 SYNTH_TOP=pmd_select_tb CORE_UTILIZATION=30
       SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_qrd_out_if.sv rtl/pmd_table_if.sv
       rtl/pmd_select.sv dv/tests/unit/pmd_select_tb.sv"``
   * - ``pmd_regs`` and ``pmd_job_queue`` (handset)
     - 15,571 (14,751 placed)
     - 0, no unrouted net
     - +110.0 / +524.7 ps
     - +101.2 / +50.3 ps
     - Map
     - 42 min, 4.9 GB, one flow thread, beside another layout
     - ``make pnr FLOW_CORES=1 SYNTH_TOP=pmd_job_queue_tb CORE_UTILIZATION=30
       SYNTH_FILES="rtl/pmd_pkg.sv
       rtl/pmd_ctrl_if.sv rtl/pmd_abort_if.sv rtl/pmd_job_if.sv rtl/pmd_table_if.sv
       rtl/pmd_ring_if.sv rtl/pmd_status_if.sv rtl/pmd_fault_if.sv rtl/pmd_desc_check.sv
       rtl/pmd_job_queue.sv rtl/pmd_regs.sv dv/tests/unit/pmd_job_queue_tb.sv"``
   * - ``pmd_ram_1r1w``, 256 x 128 on four fakeregfile 128x64, macro inputs from latches
     - 447 (1,838 placed) and 4 macros
     - 0, no unrouted net
     - +454.7 / +455.7 ps
     - +128.8 / +66.9 ps
     - Map
     - 9 min, 1.6 GB, one flow thread
     - ``make pnr FLOW_CORES=1 SYNTH_TOP=pmd_ram_1r1w SYNTH_PARAMS="DEPTH 256 WIDTH 128"
       SYNTH_NAME=pmd_ram_1r1w_macro``
   * - ``pmd_re_issue`` (handset), RE buffer on eight fakeregfile 128x64, macro inputs from
       latches
     - 8,140 (10,916 placed) and 8 macros
     - 0, no unrouted net
     - +271.9 / +364.0 ps
     - +63.7 / +30.7 ps
     - Map
     - 26 min, 4.9 GB, two flow threads
     - ``make pnr FLOW_CORES=2 SYNTH_TOP=pmd_re_issue_syn CORE_UTILIZATION=20`` with the
       files given below
   * - K-best clock gate, ``pmd_kbest_gate`` and ``pmd_clock_gate``, with the enable from a
       flop
     - 244 (417 placed)
     - 0, no unrouted net
     - +1,510.0 / +1,584.3 ps
     - +54.8 / +27.4 ps
     - Map
     - 3 min, 0.97 GB, one flow thread
     - ``make pnr FLOW_CORES=1 SYNTH_TOP=pmd_clock_gate_syn SYNTH_FILES="rtl/pmd_pkg.sv
       rtl/pmd_grp_info_if.sv rtl/pmd_kbest_gate.sv rtl/pmd_clock_gate.sv
       syn/pmd_gate_domain_syn.sv syn/pmd_clock_gate_syn.sv"``
   * - QRD tree level (handset), first level of a column step
     - 14,727
     - 0, no unrouted net
     - +813.0 / +1,480.8 ps
     - +43.8 / +25.6 ps
     - Flow, with the ports timed from the clock port
     -
     - ``make pnr SYNTH_TOP=pmd_qrd_level_syn CORE_UTILIZATION=30
       SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_cordic.sv rtl/pmd_qrd_level.sv
       syn/pmd_qrd_level_syn.sv"``
   * - QRD tree level (CPE), second level of a column step, four pairs, through the
       pin-limited wrapper
     - 15,319 (15,192 placed)
     - 0, no unrouted net
     - +801.9 / +1,512.2 ps
     - +52.2 / +24.4 ps
     - Map
     - 24 min, 5.1 GB, two flow threads
     - ``make pnr FLOW_CORES=2 SYNTH_TOP=pmd_qrd_level_syn SYNTH_PARAMS="NR 8 NT_MAX 8"
       SYNTH_NAME=pmd_qrd_level_cpe CORE_UTILIZATION=30 SYNTH_FILES="rtl/pmd_pkg.sv
       rtl/pmd_cordic.sv rtl/pmd_qrd_level.sv syn/pmd_load_chain_syn.sv
       syn/pmd_observe_syn.sv syn/pmd_qrd_level_syn.sv"``
   * - Ingest's packet reader (CPE, ``DMA 1``) with the RE buffer on 16 fakeregfile
       128x64, macro inputs from latches, normalizer as a shell
     - 18,188 (18,532 placed) and 16 macros
     - 0, no unrouted net
     - +203.3 / +724.9 ps
     - +58.8 / +25.4 ps
     - Map
     - 51 min, 8.6 GB, two flow threads, beside another layout
     - ``make pnr FLOW_CORES=2 SYNTH_TOP=pmd_ingest_reader_syn CORE_UTILIZATION=30`` with
       the files of its wrapper row (Layout wrappers)
   * - Ingest's normalizer (CPE, ``DMA 1``), through ``syn/pmd_normalize_syn.sv``
     - 52,551 (53,147 placed)
     - 0, no unrouted net
     - +461.5 / +1,460.9 ps
     - +57.0 / +26.5 ps
     - Map
     - 47 min from clock tree synthesis on, 15.9 GB, three flow threads. The first start
       was stopped in global routing to free memory for another layout, and the run went
       on from its clock tree.
     - ``make pnr FLOW_CORES=3 SYNTH_TOP=pmd_normalize_syn CORE_UTILIZATION=30`` with the
       files of its wrapper row (Layout wrappers)
   * - QRD row store (CPE), 32 x 579 on 13 fakeregfile 32x46, macro inputs from latches
     - 1,790 (4,719 placed) and 13 macros
     - 0, no unrouted net
     - +722.4 / +945.1 ps
     - +65.2 / +32.0 ps
     - Map
     - 22 min, 3.1 GB, one flow thread
     - ``make pnr FLOW_CORES=1 SYNTH_TOP=pmd_ram_1r1w_syn CORE_UTILIZATION=30
       SYNTH_PARAMS="DEPTH 32 WIDTH 579" SYNTH_NAME=pmd_qrd_rows SYNTH_FILES="rtl/pmd_pkg.sv
       rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv syn/pmd_ram_1r1w_syn.sv"``
   * - K-best sorter engine of the last search level (handset)
     - 22,690 (23,320 placed)
     - 0, no unrouted net
     - +738.7 / +1,526.8 ps
     - +57.7 / +26.5 ps
     - Map
     - 40 min (detailed routing 29 min), 8.3 GB, three flow threads
     - ``make pnr FLOW_CORES=3 SYNTH_TOP=pmd_kbest_sorter_syn CORE_UTILIZATION=30
       SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_kbest_sorter.sv syn/pmd_kbest_sorter_syn.sv"``
   * - K-best expander of the last search level (handset)
     - 30,011 (30,722 placed)
     - 0, no unrouted net
     - +379.4 / +1,412.1 ps
     - +47.9 / +20.1 ps
     - Map
     - 49 min, 11.1 GB, three flow threads
     - ``make pnr FLOW_CORES=3 SYNTH_TOP=pmd_kbest_expand_syn CORE_UTILIZATION=30
       SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_kbest_expand.sv syn/pmd_kbest_expand_syn.sv"``
   * - K-best expander of level 0 (CPE), 15 interference terms, through the pin-limited
       wrapper
     - 35,093 (35,465 placed)
     - 0, no unrouted net
     - +381.3 / +1,415.8 ps
     - +47.1 / +17.9 ps
     - Map
     - 48 min, 11.7 GB, three flow threads, beside the handset's full-top synthesis
     - ``make pnr FLOW_CORES=3 SYNTH_TOP=pmd_kbest_expand_syn CORE_UTILIZATION=30
       SYNTH_PARAMS="NT_MAX 8 RE_INTERVAL 8" SYNTH_NAME=pmd_kbest_expand_cpe`` with the
       files of its wrapper row (Layout wrappers)
   * - K-best row store of layer 0 (handset), 32 x 159 on 4 fakeregfile 32x46, macro inputs
       from latches
     - 512 (1,447 placed) and 4 macros
     - 0, no unrouted net
     - +884.1 / +1,022.3 ps
     - +79.5 / +33.2 ps
     - Map
     - 7 min, 1.4 GB, one flow thread
     - ``make pnr FLOW_CORES=1 SYNTH_TOP=pmd_ram_1r1w_syn CORE_UTILIZATION=30
       SYNTH_PARAMS="DEPTH 32 WIDTH 159" SYNTH_NAME=pmd_kbest_rows
       SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv
       syn/pmd_ram_1r1w_syn.sv"``
   * - K-best row store of layer 0 (handset) behind the K-best clock gate, 32 x 159 on 4
       fakeregfile 32x46, macro inputs from latches, written through the pivot square
     - 2,635 (3,759 placed) and 4 macros
     - 0, no unrouted net
     - +0.0 / +477.0 ps
     - +38.1 / +20.0 ps
     - Map
     - 16 min, 2.1 GB, one flow thread
     - ``make pnr FLOW_CORES=1 SYNTH_TOP=pmd_kbest_rows_gate_syn CORE_UTILIZATION=30
       SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_grp_info_if.sv rtl/pmd_kbest_gate.sv
       rtl/pmd_clock_gate.sv rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv
       syn/pmd_gate_domain_syn.sv syn/pmd_kbest_rows_gate_syn.sv"``
   * - Back substitution of the R inversion (handset)
     - 35,422 (37,418 placed)
     - 0, no unrouted net
     - +280.2 / +1,400.6 ps
     - +51.7 / +24.5 ps
     - Map
     - 52 min, 11.5 GB, three flow threads
     - ``make pnr FLOW_CORES=3 SYNTH_TOP=pmd_rinv_backsub_syn CORE_UTILIZATION=30
       SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_rinv_backsub.sv syn/pmd_rinv_backsub_syn.sv"``
   * - LMMSE filter of the R inversion (handset)
     - 34,010 (36,391 placed)
     - 0, no unrouted net
     - +589.5 / +1,495.9 ps
     - +54.6 / +23.5 ps
     - Map
     - 47 min, 11.2 GB, three flow threads
     - ``make pnr FLOW_CORES=3 SYNTH_TOP=pmd_rinv_filter_syn CORE_UTILIZATION=30
       SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_rinv_filter.sv syn/pmd_rinv_filter_syn.sv"``
   * - LMMSE bias and LLR scale of the R inversion (handset)
     - 8,363
     - 0, no unrouted net
     - +943.9 / +1,553.1 ps
     - +57.0 / +26.1 ps
     - Map
     - Within 5 to 48 min and 5.7 GB, three flow threads
     - ``make pnr SYNTH_TOP=pmd_rinv_scale_syn CORE_UTILIZATION=30
       SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_rinv_scale.sv syn/pmd_rinv_scale_syn.sv"``
   * - QRD output path into the selector (CPE), reduced: R's diagonal, the permutation and
       the decision from the row stores of the column steps through the pivot order select
       into the selector's metric stage, 56 fakeregfile 32x46 with macro inputs from latches
     - 24,372 (17,547 placed) and 56 macros
     - 0, no unrouted net
     - +176.8 / +922.6 ps
     - +52.9 / +20.1 ps
     - Map
     - 37 min, 9.0 GB, two flow threads
     - ``make pnr FLOW_CORES=2 CORE_UTILIZATION=30 SYNTH_TOP=pmd_qrd_select_syn
       SYNTH_PARAMS="REDUCED 1" SYNTH_OPT_HIER=1 SYNTH_NAME=pmd_qrd_select_layout``
       with the files of its wrapper row
   * - Input stage of the R inversion (CPE), reduced: the capture of R's real half above the
       diagonal, the sigma square, the diagonal minimum and the reciprocal request select
       with ``pmd_recip``, through ``syn/pmd_rinv_prep_syn.sv``
     - 21,627 (22,306 placed)
     - 0, no unrouted net
     - +608.6 / +1,524.8 ps
     - +58.5 / +27.5 ps
     - Map
     - 32 min, 7.6 GB, two flow threads
     - ``make pnr FLOW_CORES=2 CORE_UTILIZATION=30 SYNTH_TOP=pmd_rinv_prep_syn
       SYNTH_HIERARCHICAL=0 SYNTH_NAME=pmd_rinv_prep_layout`` with the files of its
       wrapper row
   * - ``pmd_select`` (CPE), through the pin-limited ``syn/pmd_select_cpe_syn.sv``
     - 49,455 (52,595 placed)
     - 0, no unrouted net
     - +537.9 / +1,527.0 ps
     - +51.0 / +19.1 ps
     - Map
     - 65 min, 20.4 GB, three flow threads
     - ``make pnr FLOW_CORES=3 SYNTH_TOP=pmd_select_cpe_syn CORE_UTILIZATION=30
       SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_qrd_out_if.sv rtl/pmd_table_if.sv
       rtl/pmd_select.sv syn/pmd_select_cpe_syn.sv"``
   * - ``pmd_mve`` (handset), through its test top, 971 pins, 16 fakeregfile 32x46 with
       macro inputs from latches
     - 50,090 (53,723 placed) and 16 macros
     - 0, no unrouted net
     - +490.4 / +864.5 ps
     - +49.7 / +22.5 ps
     - Map
     - 48 min, 16.0 GB, three flow threads
     - ``make pnr FLOW_CORES=3 SYNTH_TOP=pmd_mve_tb CORE_UTILIZATION=30
       SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_re_if.sv rtl/pmd_grp_param_if.sv
       rtl/pmd_vec_if.sv rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv rtl/pmd_mve.sv
       dv/tests/unit/pmd_mve_tb.sv"``
   * - ``pmd_dma`` (CPE), through the flat-port ``syn/pmd_dma_syn.sv``, 4 fakeregfile 64x64
       with macro inputs from latches
     - 52,357 (54,831 placed) and 4 macros
     - 0, no unrouted net
     - +163.1 / +303.6 ps
     - +49.5 / +18.4 ps
     - Map
     - 71 min, 17.5 GB, three flow threads
     - ``make pnr FLOW_CORES=3 SYNTH_TOP=pmd_dma_syn CORE_UTILIZATION=30
       SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_axi_if.sv rtl/pmd_axis_if.sv
       rtl/pmd_dma_ar_if.sv rtl/pmd_dma_buffer_if.sv rtl/pmd_dma_burst_if.sv
       rtl/pmd_dma_group_if.sv rtl/pmd_dma_r_if.sv rtl/pmd_dma_stream_if.sv
       rtl/pmd_fault_if.sv rtl/pmd_flush_if.sv rtl/pmd_job_if.sv rtl/pmd_ring_if.sv
       rtl/pmd_status_if.sv rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv
       rtl/pmd_dma_ring.sv rtl/pmd_dma_stream.sv rtl/pmd_dma_read.sv
       rtl/pmd_dma_arbiter.sv rtl/pmd_dma_write_fifo.sv rtl/pmd_dma_write_pack.sv
       rtl/pmd_dma_write_burst.sv rtl/pmd_dma_write_track.sv rtl/pmd_dma_write.sv
       rtl/pmd_dma_fault_merge.sv rtl/pmd_dma_read_side.sv rtl/pmd_dma.sv
       rtl/pmd_axi_write_port.sv rtl/pmd_axi_read_port.sv syn/pmd_dma_syn.sv"``
   * - ``pmd_lmmse_llr`` (handset), through its test top, 1,052 pins, 5 fakeregfile 32x46
       with macro inputs from latches
     - 53,243 (54,981 placed) and 5 macros
     - 0, no unrouted net
     - +277.6 / +369.1 ps
     - +54.1 / +24.7 ps
     - Map
     - 65 min, 17.2 GB, three flow threads
     - ``make pnr FLOW_CORES=3 SYNTH_TOP=pmd_lmmse_llr_tb CORE_UTILIZATION=30
       SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_vec_if.sv rtl/pmd_grp_param_if.sv
       rtl/pmd_llr_if.sv rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv
       rtl/pmd_lmmse_llr.sv dv/tests/unit/pmd_lmmse_llr_tb.sv"``
   * - ``pmd_list_llr`` (handset), through its test top, 853 pins, 7,730 um^2
     - 57,937 (58,031 placed)
     - 0, no unrouted net
     - +451.5 / +1,170.1 ps
     - +44.4 / +15.3 ps
     - Map
     - 87 min, 18.4 GB, three flow threads
     - ``make pnr FLOW_CORES=3 SYNTH_TOP=pmd_list_llr_tb CORE_UTILIZATION=30
       SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_grp_param_if.sv rtl/pmd_llr_if.sv
       rtl/pmd_kbest_list_if.sv rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv
       rtl/pmd_list_llr.sv dv/tests/unit/pmd_list_llr_tb.sv"``
   * - ``pmd_pack`` (handset, ``DMA 0``), through its test top, 1,474 pins, 10 fakeregfile
       32x46 with macro inputs from latches
     - 59,640 (62,026 placed) and 10 macros
     - 0, no unrouted net
     - +378.1 / +844.4 ps
     - +49.2 / +20.4 ps
     - Map
     - 87 min, 20.5 GB, three flow threads
     - ``make pnr FLOW_CORES=3 SYNTH_TOP=pmd_pack_tb SYNTH_PARAMS="DMA 0"
       CORE_UTILIZATION=30 SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_llr_if.sv
       rtl/pmd_grp_info_if.sv rtl/pmd_grp_param_if.sv rtl/pmd_axis_if.sv
       rtl/pmd_status_if.sv rtl/pmd_release_if.sv rtl/pmd_abort_if.sv
       rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv rtl/pmd_pack_convert.sv
       rtl/pmd_pack_drain.sv rtl/pmd_pack.sv dv/tests/unit/pmd_pack_tb.sv"``

Every RAM in the rows marked "macro inputs from latches" is fed through the latches of
``pmd_ram_1r1w`` (Timing in the microarchitecture document). The setup slack at a latch
input is taken at the latch's opening edge, the falling edge, before any borrowing, so it
understates the margin. The RE issue's worst setup path at both corners is of that kind,
from the abort input port through the bank select to a read-enable latch, and so is that
of ``pmd_dma``, from the LLR stream's ``tuser`` input to a write-data latch of the write
buffer.

The gated row store's slow-corner setup figure is at a latch input that borrows 308.4 ps
through the pivot square, and that path meets setup at the macro pin by +704.7 ps, which
is also the worst setup slack at any macro write-data pin. Its clock tree was balanced
with four delay buffers on the free-running side, so the flops that write the row see the
clock at 127 ps and the latches at 136 ps at the fast corner, and the latch inputs meet
hold by +56.3 / +31.5 ps at the slow / fast corner with no hold buffer. The gated clock
there drives 350 registers and 8 macro clock pins. These figures were read from the
routed database of the run with OpenSTA's ``report_checks`` to the latch inputs and the
macro write-data pins.

The two reduced rows are of wrappers that fold only what their timed paths feed, so
synthesis removes the rest (Layout wrappers). In the QRD output path, the worst setup path
at the slow corner is the one of interest, from a row-store macro of the fifth column step
through the pivot order select into ``u_select/metric_log_max``, and it loses 389 ps
between synthesis (+566.2 ps) and routing. The reduction leaves out Q1H, the off-diagonal
R and 48 of the 104 macros, and with them most of the load on the permutation bits, which
drive up to 288 select inputs each in the whole path. In the R inversion's input stage,
the worst path runs from ``prep_layers`` to ``diag_min``. The capture enable there drives
about 800 registers where the whole unit has about 6,700, and that enable is the worst
path of the whole wrapper before placement (+482.4 ps, Synthesis of units), so the
reduced run does not time it.

The table below gives how far each unit has been laid out.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Unit
     - Laid out
     - Through
   * - ``pmd_select``
     - Whole
     - ``dv/tests/unit/pmd_select_tb.sv``
   * - ``pmd_regs`` and ``pmd_job_queue``
     - Whole, together
     - ``dv/tests/unit/pmd_job_queue_tb.sv``
   * - ``pmd_re_issue``
     - Whole
     - ``syn/pmd_re_issue_syn.sv``
   * - ``pmd_kbest_gate`` and ``pmd_clock_gate``
     - Whole, together
     - ``syn/pmd_clock_gate_syn.sv``
   * - ``pmd_qrd``
     - By sub-module: one tree level of each build and the CPE row store routed clean.
       The output path through the selector's first stage routed clean at a reduced size,
       with R's diagonal, the permutation and the decision. The whole path
       (``syn/pmd_qrd_select_syn.sv``, 71,769 cells and 104 macros) is synthesized only,
       because layouts of 52,000 to 62,000 placed cells peaked at 16.0 to 20.5 GB here,
       and the machine has 24 GB
     - ``syn/pmd_qrd_level_syn.sv``, ``syn/pmd_ram_1r1w_syn.sv``,
       ``syn/pmd_qrd_select_syn.sv``
   * - ``pmd_rinv``
     - By sub-module: the back substitution, the filter and the scale routed clean, and
       the input stage at a reduced size, with the real half of R. Its own logic whole
       (``syn/pmd_rinv_syn.sv``, 67,785 cells) is synthesized only, for the memory reason
       given for the QRD output path
     - ``syn/pmd_rinv_scale_syn.sv``, ``syn/pmd_rinv_filter_syn.sv``,
       ``syn/pmd_rinv_backsub_syn.sv``, ``syn/pmd_rinv_prep_syn.sv``
   * - ``pmd_kbest``
     - By sub-module: the expander of each build, one sorter engine and the row store of
       layer 0, alone and behind the clock gate, routed clean
     - ``syn/pmd_kbest_sorter_syn.sv``, ``syn/pmd_ram_1r1w_syn.sv``,
       ``syn/pmd_kbest_expand_syn.sv``, ``syn/pmd_kbest_rows_gate_syn.sv``
   * - ``pmd_ingest``
     - By sub-module: the packet reader with the RE buffer and the normalizer routed clean
       (CPE). Synthesized whole with the RE issue (Synthesis of units). Two whole-unit
       layouts of earlier RTL did not finish: the first was stopped for memory in detailed routing at 20 % (10.5 GB),
       beside two full-top syntheses, and the second, with ``FLOW_CORES=2``, for time in
       the first pass of detailed routing at 80 %, with 5,462 violations open and 14.2 GB
       in use
     - ``dv/tests/unit/pmd_ingest_tb.sv``
   * - ``pmd_mve``
     - Whole
     - ``dv/tests/unit/pmd_mve_tb.sv``
   * - ``pmd_lmmse_llr``
     - Whole
     - ``dv/tests/unit/pmd_lmmse_llr_tb.sv``
   * - ``pmd_list_llr``
     - Whole. The first layout, of the RTL before the scaling was split over two more
       stages, missed setup at the slow corner by 19.96 ps after global routing, on the
       path from the chunk counter through the chunk select, the PED difference and the
       scale multiply, and was stopped in detailed routing
     - ``dv/tests/unit/pmd_list_llr_tb.sv``
   * - ``pmd_pack``
     - Whole
     - ``dv/tests/unit/pmd_pack_tb.sv``
   * - ``pmd_select`` (CPE)
     - Whole, through a pin-limited wrapper that shifts the inputs in and folds the outputs
     - ``syn/pmd_select_cpe_syn.sv``
   * - ``pmd_dma``
     - Whole, through a flat-port wrapper
     - ``syn/pmd_dma_syn.sv``

``make pnr`` also reports the setup and hold slack at the enable of every ICG cell. The
K-best clock gate's enable check has +2,080.1 / +2,228.6 ps setup and +215.7 / +102.7 ps
hold slack at the slow / fast corner, and in the row store layout behind the gate it has
+1,968.6 / +2,162.6 ps setup and +320.3 / +164.2 ps hold. The enable is one flop of the
free-running clock, so the depth of the gated clock tree does not enter its launch, but
the gated tree in the clock gate wrapper is two buffers deep, and the check must be timed
again in a K-best layout, where the gate drives a far larger tree.

Layout wrappers
~~~~~~~~~~~~~~~

A layout wrapper puts a flop on every input and output of its unit, as the neighbouring
unit drives and takes that port in the design, so the port delays of the constraints reach
the unit only through flops. Each wrapper keeps the shipped parameters of the handset,
except the QRD row store, which has the CPE's size. The wrapper itself comes last in
``SYNTH_FILES``.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Wrapper
     - Unit
     - Files in ``SYNTH_FILES``, after ``rtl/pmd_pkg.sv``
   * - ``syn/pmd_clock_gate_syn.sv``
     - K-best clock gate and its enable, with a data word through the gated domain
     - ``rtl/pmd_grp_info_if.sv rtl/pmd_kbest_gate.sv rtl/pmd_clock_gate.sv
       syn/pmd_gate_domain_syn.sv``
   * - ``syn/pmd_qrd_level_syn.sv``
     - A tree level of a QRD column step, its rows shifted in and its outputs folded
       (``SYNTH_PARAMS="NR 8 NT_MAX 8"`` for the CPE)
     - ``rtl/pmd_cordic.sv rtl/pmd_qrd_level.sv syn/pmd_load_chain_syn.sv
       syn/pmd_observe_syn.sv``
   * - ``syn/pmd_ram_1r1w_syn.sv``
     - A ``pmd_ram_1r1w`` of ``DEPTH`` x ``WIDTH`` written and read from flops: the row
       store of a QRD column step (``SYNTH_PARAMS="DEPTH 32 WIDTH 579"``) and the K-best
       row store of layer 0, the largest, which feeds level 0 (``"DEPTH 32 WIDTH 159"``)
     - ``rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv``
   * - ``syn/pmd_rinv_scale_syn.sv``
     - LMMSE bias and LLR scale of the R inversion
     - ``rtl/pmd_rinv_scale.sv``
   * - ``syn/pmd_rinv_backsub_syn.sv``
     - Back substitution of the R inversion
     - ``rtl/pmd_rinv_backsub.sv``
   * - ``syn/pmd_rinv_filter_syn.sv``
     - LMMSE filter generation of the R inversion
     - ``rtl/pmd_rinv_filter.sv``
   * - ``syn/pmd_kbest_expand_syn.sv``
     - Child expansion of level 0, the last level of the K-best search, its inputs shifted
       in and its outputs folded (``SYNTH_PARAMS="NT_MAX 8 RE_INTERVAL 8"`` for the CPE)
     - ``rtl/pmd_kbest_expand.sv syn/pmd_load_chain_syn.sv syn/pmd_observe_syn.sv``
   * - ``syn/pmd_kbest_sorter_syn.sv``
     - One sorter engine of level 0, the level with the longest paths and the widest path
     - ``rtl/pmd_kbest_sorter.sv``
   * - ``syn/pmd_kbest_rows_gate_syn.sv``
     - Row store of layer 0 on the gated clock behind ``pmd_kbest_gate`` and
       ``pmd_clock_gate``, written through the pivot square as in ``pmd_kbest``
     - ``rtl/pmd_grp_info_if.sv rtl/pmd_kbest_gate.sv rtl/pmd_clock_gate.sv
       rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv syn/pmd_gate_domain_syn.sv``
   * - ``syn/pmd_select_cpe_syn.sv``
     - Selector at the CPE's size, with its inputs shifted in and its outputs folded onto
       32 pins, 70 pins in all
     - ``rtl/pmd_qrd_out_if.sv rtl/pmd_table_if.sv rtl/pmd_select.sv``
   * - ``syn/pmd_qrd_select_syn.sv``
     - QRD output path at the CPE's size: the row stores of the column steps read through
       the QRD's output slot and pivot-order select into the selector's first stage. For
       layout, ``SYNTH_PARAMS="REDUCED 1" SYNTH_OPT_HIER=1`` folds only the diagonal of R,
       the permutation and the decision, which leaves 24,372 cells and 56 macros in
       ``make synth``, with the worst setup slack (+566.2 ps) on the same path class
     - ``rtl/pmd_qrd_in_if.sv rtl/pmd_qrd_out_if.sv rtl/pmd_fault_if.sv
       rtl/pmd_table_if.sv rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv rtl/pmd_qrd.sv
       rtl/pmd_select.sv syn/pmd_load_chain_syn.sv syn/pmd_observe_syn.sv
       syn/pmd_qrd_norm_shell_syn.sv syn/pmd_qrd_step_shell_syn.sv``
   * - ``syn/pmd_rinv_syn.sv``
     - The R inversion's own logic at the CPE's size, its input stage with the sigma
       square and the reciprocal request select among it
     - ``rtl/pmd_qrd_out_if.sv rtl/pmd_grp_param_if.sv rtl/pmd_table_if.sv
       rtl/pmd_recip.sv rtl/pmd_rinv.sv syn/pmd_load_chain_syn.sv syn/pmd_observe_syn.sv
       syn/pmd_rinv_backsub_shell_syn.sv syn/pmd_rinv_filter_shell_syn.sv
       syn/pmd_rinv_scale_shell_syn.sv``
   * - ``syn/pmd_rinv_prep_syn.sv``
     - The R inversion of ``syn/pmd_rinv_syn.sv`` reduced for layout, with Q1H, the
       imaginary half of R and the off-diagonal tree entries tied low or left unfolded. In
       ``make synth`` with ``SYNTH_HIERARCHICAL=0`` it has 21,627 cells, and its worst setup
       slack (+932.3 ps) is in the sigma square, because the capture enable drives far fewer
       registers
     - The files of the ``syn/pmd_rinv_syn.sv`` row
   * - ``syn/pmd_normalize_syn.sv``
     - Ingest's normalizer at the CPE's size
     - ``rtl/pmd_qrd_in_if.sv rtl/pmd_grp_info_if.sv rtl/pmd_normalize.sv
       syn/pmd_load_chain_syn.sv syn/pmd_observe_syn.sv``
   * - ``syn/pmd_ingest_reader_syn.sv``
     - Ingest's packet reader at the CPE's size with the RE buffer's four banks, written
       as ``pmd_re_issue`` writes them
     - ``rtl/pmd_axis_if.sv rtl/pmd_job_if.sv rtl/pmd_flush_if.sv rtl/pmd_qrd_in_if.sv
       rtl/pmd_grp_info_if.sv rtl/pmd_release_if.sv rtl/pmd_fault_if.sv
       rtl/pmd_rebuf_if.sv rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv
       rtl/pmd_ingest_skid.sv rtl/pmd_ingest_fault.sv rtl/pmd_ingest.sv
       syn/pmd_load_chain_syn.sv syn/pmd_observe_syn.sv syn/pmd_normalize_shell_syn.sv``

The CPE wrappers and the two handset wrappers above that name ``syn/pmd_load_chain_syn.sv``
shift their inputs in from 8 pins and fold their outputs onto 8 pins by XOR in two
registered steps, because the flow removes logic whose outputs reach no pin. The handset
expander and QRD level rows of the Layout table were run with earlier versions of these two
wrappers, which had a pin for every port, so their commands there repeat those runs only
with those versions. A wrapper of a unit whose own logic shares a module with large
sub-units takes a shell in place of each sub-unit (``syn/*_shell_syn.sv``). A shell has
the name and ports of the RTL module that it replaces, registers the inputs that the
unit's logic drives and drives from flops the outputs that the logic reads, and is listed
in ``SYNTH_FILES`` in place of that module's file, so that listing both fails on a
duplicate module.

Both clock gate wrappers take the gate, its enable and the registers in front of them from
``syn/pmd_gate_domain_syn.sv``, which is not a layout top of its own. The row store
wrapper writes its store with a K-best store flop that is set on every parameter
broadcast, as ``param.store`` is in the design, and opens the gate with a separate flop
that is set on K-best broadcasts only. A write on a broadcast of the other detector
therefore takes effect only while the gated clock runs, as in ``pmd_kbest``.

The CPE selector's own ports (9,399 of them) are more than the about 5,650 pin positions
of its die at 30 % utilization and the default pin spacing (a count taken by placing pins
on an empty die of that size in OpenROAD), so it is laid out through ``syn/pmd_select_cpe_syn.sv``.
That wrapper shifts the QRD result and the threshold and label tables in through a 32-bit
chain, one word a cycle, takes every output of the selector into a flop, and folds these
flops onto 32 pins by XOR in two registered steps. The threshold table is read from flops
in the same cycle, as the register file reads it, and each handshake has a flop. The
chain, the table and the fold are not part of the design (15,701 cells, 4,538 um^2). The
selector inside keeps all of its 9,413 flops, and its 33,754 cells are more than the
33,701 that it has with its ports on pins.

``pmd_re_issue`` is laid out through its flat-port wrapper ``syn/pmd_re_issue_syn.sv``
with the handset's parameters, and its run names these files:

.. code-block:: text

   make pnr SYNTH_TOP=pmd_re_issue_syn CORE_UTILIZATION=20 SYNTH_FILES="rtl/pmd_pkg.sv \
     rtl/pmd_rebuf_if.sv rtl/pmd_grp_info_if.sv rtl/pmd_grp_param_if.sv rtl/pmd_release_if.sv \
     rtl/pmd_abort_if.sv rtl/pmd_re_if.sv rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv \
     rtl/pmd_re_issue.sv syn/pmd_re_issue_syn.sv"

The wrapper leaves undriven the interface members that the RE issue never reads, so
Verilator ``-Wall`` needs the waiver file ``syn/pmd_re_issue_syn.vlt`` on its command line.
``make lint`` checks the shipped builds only, not the wrappers in ``syn/``. To lint a
layout wrapper, give Verilator the same files with the package's waivers, and for the row
store the macro models and the include folder ``rtl``:

.. code-block:: text

   verilator --lint-only -Wall -Irtl --top-module pmd_ram_1r1w_syn -GDEPTH=32 -GWIDTH=579 \
     rtl/lint_waivers.vlt rtl/pmd_pkg.sv rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv syn/pmd_ram_1r1w_syn.sv \
     -f dv/macros/pmd_macros.f

The wrappers that leave interface members unread give ``UNUSEDSIGNAL`` warnings: those of
``pmd_dma``, the ingest packet reader, the QRD output path and the R inversion, and the
RE issue's, which its waiver file covers. The other layout wrappers pass with no waiver.
``syn/pnr_summary.py`` reads the reports of one run and prints its row of the layout
table, with the routed and unrouted nets, the placed cell count and the macros, and it
stops with an error on any missing report or unparsed line:

.. code-block:: text

   python3 syn/pnr_summary.py build/syn/pmd_clock_gate_syn

What the layouts leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~

- The wrappers put a flop where the neighbouring logic drives a unit, so paths through
  that logic are not laid out. These are the level logic in front of the expander and,
  except behind the clock gate, the K-best row store's write data, which in the design
  includes a 16 x 16 pivot square with no register after it.
- The RE issue, ``pmd_mve``, ``pmd_dma``, ``pmd_lmmse_llr`` and ``pmd_pack`` are the units with macros
  and logic together that have been routed whole. Of the row stores on the gated K-best
  clock, only the row store of layer 0 has been routed behind the clock gate, and the gate
  there drives far fewer sinks than in the whole K-best unit (README, Known issues).
- The macros need 50 ps of hold, and the clock tree reaches them after the flops that
  drive them. Before the latches at the macro inputs, hold was repaired with buffers on
  estimated parasitics and the QRD row store ended 5.9 ps short after detailed routing
  (design review PD2). Every layout with macros in the table above has the latches and
  needed no hold buffer at a macro pin.
- The register that the ports are timed from is the first that the tool lists, so the
  port model is off by up to the block's own skew (44 and 37 ps in the QRD row store), and
  no clock uncertainty is set.
- No routed netlist has been simulated at gate level.

Full tops
---------

``make synth`` keeps the units as modules (``SYNTH_HIERARCHICAL=1`` in ``syn/config.mk``)
and writes the cells, area and macros of each unit to ``unit_area.txt`` in its build
folder. The full tops are mapped with the flow's ABC area script (``ABC_AREA=1``), because
a handset run with the default speed script was still mapping after 1 hour 50 minutes.
Slack is before placement, with ideal clocks. The slack of all paths includes those that
start at ``rst_n``, which is one unbuffered net before placement. The CPE's timing step
needs about 13.5 GB for one corner, so its slow corner is timed by ``make synth`` with
``CORNERS=WC`` and its fast corner afterwards by ``make synth-timing``.

Both netlists below are of the release RTL, with the current flop map. The slack of all
paths includes those that start at ``rst_n``. The worst setup path of both tops at the slow
corner ends at a latch at a RAM macro input, where the slack is taken at the latch's
opening edge, the falling edge, before any borrowing (Layout), so it understates the
margin of that path.

.. list-table::
   :header-rows: 1
   :widths: 9 10 8 5 14 12 16 26

   * - Top
     - Cells
     - Area (um^2)
     - Macros
     - Worst setup slack, slow / fast corner
     - Worst hold slack, slow / fast corner
     - Run time, peak memory
     - Command
   * - ``pmd_top_hs``
     - 2,393,026
     - 302,666
     - 71
     - +211.0 / +709.1 ps
     - +73.8 / +36.7 ps
     - 49 min, 10.5 GB, beside a layout of 11.7 GB
     - ``make synth SYNTH_TOP=pmd_top_hs ABC_AREA=1``
   * - ``pmd_top_cpe``
     - 3,842,019
     - 506,910
     - 188
     - +183.3 / +340.2 ps
     - +73.8 / +36.7 ps
     - 1 h 20 min and 13.5 GB, then 5 min 29 s and 13.6 GB
     - ``make synth SYNTH_TOP=pmd_top_cpe ABC_AREA=1 CORNERS=WC``, then ``make
       synth-timing SYNTH_TOP=pmd_top_cpe CORNERS=BC``

The worst setup path of both tops at the slow corner starts at the R inversion's K-best
parameter register (``param.kb_r_re``) and ends at a write-data latch of a K-best row store
macro (level 1 in the handset, level 7 in the CPE), through the pivot square of the row
store's write word, which has no register after it (README, Known issues). The report
names only the worst path, so the worst path into a flop of these two netlists is not
given. At the fast corner the handset's worst path ends at the same latch. The CPE's starts at
``rst_n`` and ends at a write-data latch of the DMA's write buffer, and from flops and the
other inputs its worst is +682.5 ps at ``prdata``. The QRD normalizer's captured channel,
which missed setup by 1,158.4 ps in the CPE before its layers were masked (design review
RR7), meets it in the CPE netlist, because no path of it misses.

The worst hold paths at both corners now end at flops of ingest's normalizer, and no
macro pin is among them, because every macro input comes from a latch. These figures are
before any clock tree or hold repair, which the layout flow adds. The enable of the K-best
clock gate has +2,194.3 / +2,282.8 ps of setup and +111.5 / +52.5 ps of hold slack at the
slow / fast corner in both tops.

Nets with the most loads
~~~~~~~~~~~~~~~~~~~~~~~~

These are the ten nets with the most loads in each netlist, from ``make fanout``, which
``make synth`` runs after synthesis. Loads are counted through buffers and across the kept
hierarchy, per bit, and a net without an RTL name is named by the cells that drive it. The
clocks are left out: 82,154 loads on ``clk`` and 149,559 on the gated K-best clock in the
handset, and 243,400 and 182,017 in the CPE. The microarchitecture document gives the
reason each of these nets is kept (Timing), apart from ``rst_n``, which it covers under
Reset. The load enable of the CPE's inverse stage (``prep_take`` of ``u_core.u_rinv``) had
6,172 loads in the previous CPE netlist. It is not among the ten of this one, so the report
gives no count for it.

.. list-table:: Handset
   :header-rows: 1
   :widths: 50 35 15

   * - Net
     - Instance
     - Loads
   * - ``fetch_column[0]``, ``[3]`` and ``[6]`` of the QRD steps
     - ``u_core.u_qrd``
     - 3,873 each
   * - ``rst_n``
     - Top
     - 2,549
   * - ``link_next_ctx[20]``, the ``next_ctx`` output of a K-best level
     - ``u_core.u_kbest``
     - 2,463
   * - ``fetch_column[1]``, ``[4]`` and ``[7]``
     - ``u_core.u_qrd``
     - 1,977 each
   * - ``link_next_ctx[10]``
     - ``u_core.u_kbest``
     - 1,648
   * - ``!(in.ready && in.valid)``, the input register enable
     - ``u_core.u_rinv``
     - 1,640

.. list-table:: CPE
   :header-rows: 1
   :widths: 50 35 15

   * - Net
     - Instance
     - Loads
   * - ``fetch_column[0]``, ``[4]``, ``[8]``, ``[12]``, ``[16]``, ``[20]`` and ``[24]`` of
       the QRD steps
     - ``u_core.u_qrd``
     - 7,745 each
   * - ``!(in.ready && in.valid)``, the input register enable
     - ``u_core.u_rinv``
     - 5,495
   * - ``inverse_take``, the load of the filter stage
     - ``u_core.u_rinv``
     - 5,376
   * - ``!(in.ready && in.valid)``, the metric register enable
     - ``u_core.u_select``
     - 4,710

Area by unit
~~~~~~~~~~~~

The cells and area of each unit come from the synthesized hierarchy of the two netlists
above. The DMA row adds up the cells and area of the four kept modules that it names. Its
macros also count the 2 of the write engine's buffer RAM (``u_buffer_ram`` of
``pmd_dma_write``), which is outside those modules, so the column adds up to the top's
188. The share is of the top's area. The rest of the area is the glue logic of the tops and
the core, and in the CPE also the DMA's ring reader (``pmd_dma_ring``, 417 um^2), its fault
merge (``pmd_dma_fault_merge``, 151 um^2) and the write engine's buffer RAM (459 um^2),
which lie outside the four modules of the DMA row.

.. list-table::
   :header-rows: 1

   * - Unit
     - Handset cells
     - Area (um^2)
     - Macros
     - Share
     - CPE cells
     - Area (um^2)
     - Macros
     - Share
   * - ``pmd_kbest``
     - 1,372,639
     - 170,340
     - 4
     - 56.3 %
     - 1,568,522
     - 198,718
     - 27
     - 39.2 %
   * - ``pmd_qrd``
     - 484,434
     - 63,340
     - 28
     - 20.9 %
     - 1,426,799
     - 191,743
     - 104
     - 37.8 %
   * - ``pmd_rinv``
     - 153,139
     - 17,730
     - 0
     - 5.9 %
     - 216,192
     - 27,237
     - 0
     - 5.4 %
   * - ``pmd_mve``
     - 89,234
     - 11,469
     - 16
     - 3.8 %
     - 181,245
     - 23,665
     - 10
     - 4.7 %
   * - ``pmd_list_llr``
     - 76,927
     - 9,523
     - 0
     - 3.1 %
     - 86,119
     - 10,581
     - 0
     - 2.1 %
   * - ``pmd_lmmse_llr``
     - 76,076
     - 9,056
     - 5
     - 3.0 %
     - 80,677
     - 10,012
     - 9
     - 2.0 %
   * - ``pmd_pack``
     - 61,336
     - 8,906
     - 10
     - 2.9 %
     - 78,981
     - 11,979
     - 18
     - 2.4 %
   * - ``pmd_ingest``
     - 46,030
     - 5,457
     - 0
     - 1.8 %
     - 81,253
     - 9,922
     - 0
     - 2.0 %
   * - ``pmd_re_issue``
     - 7,876
     - 3,288
     - 8
     - 1.1 %
     - 11,190
     - 5,900
     - 16
     - 1.2 %
   * - ``pmd_select``
     - 9,593
     - 1,523
     - 0
     - 0.5 %
     - 33,576
     - 5,529
     - 0
     - 1.1 %
   * - ``pmd_regs``
     - 11,855
     - 1,547
     - 0
     - 0.5 %
     - 13,134
     - 1,695
     - 0
     - 0.3 %
   * - ``pmd_job_queue``
     - 3,703
     - 460
     - 0
     - 0.2 %
     - 8,134
     - 1,067
     - 0
     - 0.2 %
   * - ``pmd_dma`` (read, write burst, write pack, write track)
     - Not in this build
     - Not in this build
     - Not in this build
     - Not in this build
     - 50,960
     - 7,683
     - 4
     - 1.5 %
   * - Top
     - 2,393,026
     - 302,666
     - 71
     - 100 %
     - 3,842,019
     - 506,910
     - 188
     - 100 %

The bits that each unit keeps were measured by ``make unit-bits SYNTH_TOP=pmd_top_hs`` and
``make unit-bits SYNTH_TOP=pmd_top_cpe`` on the elaborated netlist that synthesis starts
from, before any flop mapping. They are of the RTL before the QRD's ``output_read`` was
driven from a flop and before the latches at the RAM macro inputs (2,133 latch bits in the
handset's elaborated netlist). Bits in flops are registers plus arrays of 4,096 bits or fewer, which
are not put on macros. Memory macros are counted apart. The share is of all bits in flops.

.. list-table::
   :header-rows: 1

   * - Unit
     - Handset bits in flops
     - Adder bits
     - Multipliers
     - Macros
     - Share
     - CPE bits in flops
     - Adder bits
     - Multipliers
     - Macros
     - Share
   * - ``pmd_kbest``
     - 143,080
     - 43,898
     - 80
     - 4
     - 60.6 %
     - 172,953
     - 48,969
     - 192
     - 27
     - 40.1 %
   * - ``pmd_qrd``
     - 51,300
     - 28,075
     - 47
     - 28
     - 21.7 %
     - 169,298
     - 69,818
     - 111
     - 104
     - 39.3 %
   * - ``pmd_rinv``
     - 10,749
     - 2,167
     - 33
     - 0
     - 4.6 %
     - 27,500
     - 3,395
     - 33
     - 0
     - 6.4 %
   * - ``pmd_list_llr``
     - 6,989
     - 3,932
     - 6
     - 0
     - 3.0 %
     - 8,489
     - 6,189
     - 6
     - 0
     - 2.0 %
   * - ``pmd_pack``
     - 6,959
     - 816
     - 16
     - 10
     - 2.9 %
     - 9,873
     - 1,156
     - 16
     - 18
     - 2.3 %
   * - ``pmd_lmmse_llr``
     - 3,689
     - 1,882
     - 16
     - 5
     - 1.6 %
     - 4,404
     - 1,883
     - 16
     - 9
     - 1.0 %
   * - ``pmd_mve``
     - 3,377
     - 778
     - 16
     - 16
     - 1.4 %
     - 7,436
     - 1,548
     - 32
     - 10
     - 1.7 %
   * - ``pmd_ingest``
     - 3,202
     - 687
     - 17
     - 0
     - 1.4 %
     - 6,900
     - 965
     - 25
     - 0
     - 1.6 %
   * - ``pmd_select``
     - 2,463
     - 17
     - 0
     - 0
     - 1.0 %
     - 9,407
     - 17
     - 0
     - 0
     - 2.2 %
   * - ``pmd_regs``
     - 1,664
     - 604
     - 0
     - 0
     - 0.7 %
     - 1,749
     - 604
     - 0
     - 0
     - 0.4 %
   * - ``pmd_re_issue``
     - 1,269
     - 307
     - 0
     - 8
     - 0.5 %
     - 1,651
     - 565
     - 0
     - 16
     - 0.4 %
   * - ``pmd_job_queue``
     - 1,244
     - 82
     - 0
     - 0
     - 0.5 %
     - 1,252
     - 82
     - 0
     - 0
     - 0.3 %
   * - ``pmd_dma``
     -
     -
     -
     -
     -
     - 10,340
     - 879
     - 8
     - 4
     - 2.4 %
   * - Whole top
     - 235,985
     - 83,245
     - 231
     - 71
     - 100 %
     - 431,252
     - 136,070
     - 439
     - 188
     - 100 %

The microarchitecture document (Area by unit) explains the largest items and lists the
area that no throughput figure needs.

Gate-level runs
---------------

``make gate`` and ``make gate-x`` run a netlist of ``make synth`` outside CI, in Verilator
under the cocotb tests and in Icarus from X. The verification document (Gate-level runs)
gives what each checks and what neither covers. The netlists of the tops are those of the
full-top synthesis above. Every
row is one run. Memory is the peak resident size of the largest process.

.. list-table::
   :header-rows: 1
   :widths: 20 17 20 15 28

   * - Netlist
     - Run
     - Result
     - Time, peak memory
     - Command
   * - ``pmd_dma`` through ``syn/pmd_dma_syn.sv``, map, the netlist of a DMA synthesis of
       earlier RTL (52,275 cells with 4 macros, 8,433 um^2, synthesis 3 min and 0.57 GB)
     - ``test_dma_read``, the 7 of 11 cases that need no internal signal, and
       ``test_dma_write``, all 10 cases
     - 17 passed
     - 4.6 min for both builds and runs, 0.95 GB
     - ``make gate GATE_TOP=pmd_dma_syn GATE_JOBS=2``
   * - The same
     - From X, 1 reset cycle, 200 idle cycles, with the flow's cell models and with the
       primitive netlist
     - Every control output known under both, traces equal
     - Flow models: compile 7 s and 0.58 GB, run 9 s and 0.18 GB. Primitive netlist:
       compile 3 s and 0.18 GB, run 4 s and 0.06 GB
     - ``make gate-x GATE_TOP=pmd_dma_syn GATE_X_MODELS="flow primitive"``
   * - ``pmd_dma`` through ``syn/pmd_dma_syn.sv``, flow (52,839 cells)
     - From X, never reset
     - 2,212 unknown control values under both, traces equal, so the run fails as it must
     - Under 1 min
     - ``make gate-x GATE_TOP=pmd_dma_syn GATE_X_MODELS="flow primitive"
       GATE_RESET_CYCLES=0``
   * - ``pmd_re_issue`` through ``syn/pmd_re_issue_syn.sv``, flow, of older RTL (6,895 cells
       with 8 macros, against 7,875 in the layout run)
     - From X, 1 reset cycle, 200 idle cycles, both cell sets
     - Every control output known under both, traces equal
     - 9 s for both, primitive compile 0.03 GB
     - ``make gate-x GATE_TOP=pmd_re_issue_syn GATE_X_MODELS="flow primitive"``
   * - The same
     - From X, never reset
     - 603 unknown control values under both, traces equal, so the run fails as it must
     - 9 s
     - ``make gate-x GATE_TOP=pmd_re_issue_syn GATE_X_MODELS="flow primitive"
       GATE_RESET_CYCLES=0``
   * - ``pmd_regs`` and ``pmd_job_queue`` through ``dv/tests/unit/pmd_job_queue_tb.sv``
       with the CPE's parameters and ``ABC_AREA=1``, second version (2,982 flops)
     - From X, 1 reset cycle, 200 idle cycles, an APB read and an APB write, primitive
       netlist
     - Every control output known for the 214 cycles after reset, STATUS reads 0
     - Synthesis 71 s and 0.40 GB, each Icarus step under 2 s and 0.08 GB
     - ``make synth SYNTH_TOP=pmd_job_queue_tb SYNTH_PARAMS="CPE 1" ABC_AREA=1
       SYNTH_FILES="rtl/pmd_pkg.sv rtl/pmd_ctrl_if.sv rtl/pmd_abort_if.sv
       rtl/pmd_job_if.sv rtl/pmd_table_if.sv rtl/pmd_ring_if.sv rtl/pmd_status_if.sv
       rtl/pmd_fault_if.sv rtl/pmd_desc_check.sv rtl/pmd_job_queue.sv rtl/pmd_regs.sv
       dv/tests/unit/pmd_job_queue_tb.sv"``, then ``make gate-x GATE_TOP=pmd_job_queue_tb``
   * - The same, flow (``DFF_MAP_FILE=`` on the synthesis command,
       ``SYNTH_NAME=pmd_job_queue_tb_flow_map``)
     - The same
     - Failed as the CPE top of the flow's own mapping did: STATUS read ``000000X0`` and
       ``irq`` was unknown in the 7 cycles after IRQ_ENABLE was written (Flop mapping in
       the microarchitecture document)
     - Synthesis 101 s and 0.38 GB
     - ``make gate-x GATE_TOP=pmd_job_queue_tb
       GATE_NETLIST=build/syn/pmd_job_queue_tb_flow_map/results/asap7/pmd_job_queue_tb/base/1_2_yosys.v``
   * - ``pmd_top_hs`` with ``ABC_AREA=1`` (2,393,026 cells with 71 macros), release RTL
     - From X, 1 reset cycle, 200 idle cycles, an APB read and an APB write, primitive
       netlist
     - Every control output known for the 214 cycles after reset, STATUS reads 0
     - 2 min 15 s: rewrite 25 s, compile 62 s and 6.9 GB, run 47 s and 1.8 GB
     - ``make gate-x GATE_TOP=pmd_top_hs`` after ``make synth SYNTH_TOP=pmd_top_hs
       ABC_AREA=1``
   * - ``pmd_top_cpe`` with ``ABC_AREA=1`` (3,842,019 cells with 188 macros), release RTL
     - The same
     - Every control output known for the 214 cycles after reset, STATUS reads 0
     - 4 min 40 s: rewrite 39 s, compile 146 s and 11.3 GB, run 94 s and 3.0 GB
     - ``make gate-x GATE_TOP=pmd_top_cpe`` after ``make synth SYNTH_TOP=pmd_top_cpe
       ABC_AREA=1 CORNERS=WC``
   * - The same handset netlist, built as block libraries
     - ``test_top_hs[lmmse_then_kbest16]`` in Verilator
     - Passed: 4 frames bit-exact, detectors LMMSE, LMMSE, K-best, K-best, registers and
       completion records equal
     - 36 min 40 s with every library built anew (35 min 39 s of it), 1.92 GB (the
       ``pmd_mve`` block of 89,234 cells)
     - ``make gate GATE_TOP=pmd_top_hs GATE_JOBS=3 GATE_CELLS_AT_ONCE=150000``
   * - The same CPE netlist, built as block libraries (118 and the top)
     - ``test_top_cpe[lmmse_then_kbest16]`` in Verilator
     - Passed: 4 groups bit-exact in memory (244 lines), detectors LMMSE, LMMSE, K-best,
       K-best, registers and both completion records equal
     - 54 min with every library built anew (52 min 31 s of it), 3.85 GB (the ``pmd_mve``
       block of 181,245 cells), beside a CI run for its first 10 minutes
     - ``make gate GATE_TOP=pmd_top_cpe GATE_JOBS=4 GATE_CELLS_AT_ONCE=200000``
   * - A copy of an earlier handset netlist (of the flow's own flop mapping and older RTL)
       with one cell of the LLR output changed (``AO21x1`` to ``OA21x2`` at
       ``llr_tdata[59]``), a deliberate test fault
     - The same
     - Failed as it must: 4 frames differ
     - 5 min 17 s, 0.57 GB
     - The same, with ``GATE_NETLIST`` naming the copy

Each DMA run names the netlist of ``make synth SYNTH_TOP=pmd_dma_syn`` with these files,
the DMA files of ``rtl/pmd_cpe.f`` with the package, the interfaces and the RAM wrapper:

.. code-block:: text

   make synth SYNTH_TOP=pmd_dma_syn SYNTH_FILES="rtl/pmd_pkg.sv $(ls rtl/pmd_*_if.sv) \
     rtl/pmd_ram_1r1w_tile.sv rtl/pmd_ram_1r1w.sv rtl/pmd_dma_ring.sv rtl/pmd_dma_stream.sv \
     rtl/pmd_dma_read.sv rtl/pmd_dma_arbiter.sv rtl/pmd_dma_write_fifo.sv \
     rtl/pmd_dma_write_pack.sv rtl/pmd_dma_write_burst.sv rtl/pmd_dma_write_track.sv \
     rtl/pmd_dma_write.sv rtl/pmd_dma_fault_merge.sv rtl/pmd_dma_read_side.sv rtl/pmd_dma.sv \
     rtl/pmd_axi_write_port.sv rtl/pmd_axi_read_port.sv syn/pmd_dma_syn.sv"

Verilator needs about 21 kB a cell (1.92 GB for the ``pmd_mve`` block of 89,234 cells in the
handset block build above), about 50 GB for the handset netlist and 80 GB for the
CPE netlist built flat (an extrapolation), so ``make gate`` builds a top as block
libraries, one per kept module of 10,000 cells or more. ``make gate-x`` simulates a primitive netlist, whose cells are checked
one by one against the flow's models before it compiles (Cell models in the verification
document). The whole traces of both cell sets have been compared on the DMA and RE issue
netlists only, because the handset does not compile with the flow's models in the memory
allowed.
