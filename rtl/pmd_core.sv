// Detector core

module pmd_core
  import pmd_pkg::*;
#(
    parameter int unsigned NR          = NR_HS,
    parameter int unsigned NT_MAX      = NT_MAX_HS,
    parameter int unsigned Y_W         = Y_W_HS,
    parameter int unsigned RE_INTERVAL = RE_INTERVAL_HS,
    parameter int unsigned MIN_RBS     = MIN_RBS_HS,
    parameter bit          CPE         = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,
    output logic                    irq,

    pmd_axis_if.sink     ch,
    pmd_axis_if.sink     re,
    pmd_axis_if.source   llr,
    pmd_job_if.core      job,
    pmd_flush_if.ingest  flush,
    pmd_status_if.source group_status,
    pmd_status_if.sink   retired,
    pmd_ring_if.regs     ring,
    pmd_fault_if.sink    fault_dma
);

  localparam int unsigned KBEST_LANES = K_FAST_MAX / RE_INTERVAL;

  // K-best clock domain
  logic kbest_clk_force;
  logic kbest_hold;
  logic kbest_enable;
  logic kbest_clk;

  // Control
  pmd_ctrl_if ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_abort_if abort_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_table_if tables (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_fault_if fault_queue (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_fault_if fault_ingest (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_fault_if fault_qrd (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Group path
  pmd_qrd_in_if #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) qrd_in (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_qrd_out_if #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) qrd_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_qrd_out_if #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) selected (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_grp_info_if #(
      .NT_MAX(NT_MAX)
  ) info (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_grp_param_if #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) param (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_grp_info_if #(
      .NT_MAX(NT_MAX)
  ) kbest_info (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_release_if release_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // RE path
  pmd_rebuf_if #(
      .NR(NR)
  ) rebuf (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_re_if #(
      .NR (NR),
      .Y_W(Y_W)
  ) re_issued (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_vec_if #(
      .NT_MAX(NT_MAX)
  ) estimate (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_llr_if #(
      .NT_MAX(NT_MAX)
  ) lmmse_llr (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_llr_if #(
      .NT_MAX(NT_MAX)
  ) kbest_llr (
      .clk  (kbest_clk),
      .rst_n(rst_n)
  );

  pmd_kbest_list_if #(
      .NT_MAX(NT_MAX),
      .LANES (KBEST_LANES)
  ) final_list (
      .clk  (kbest_clk),
      .rst_n(rst_n)
  );

  // Job handover inside the core
  // The port is a copy of this bus because a module kept in synthesis takes only modport
  // interface ports, and the job queue and ingest each drive part of it.
  pmd_job_if job_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign job.start_valid    = job_bus.start_valid;
  assign job.start_ready    = job_bus.start_ready;
  assign job.desc           = job_bus.desc;
  assign job.slot           = job_bus.slot;
  assign job.placeholder    = job_bus.placeholder;
  assign job.start_withdraw = job_bus.start_withdraw;
  assign job.pending_valid  = job_bus.pending_valid;
  assign job.pending_id     = job_bus.pending_id;
  assign job.abort_valid    = job_bus.abort_valid;
  assign job.abort_slot     = job_bus.abort_slot;
  assign job.done_valid     = job_bus.done_valid;
  assign job.done_slot      = job_bus.done_slot;
  assign job.done_cut       = job_bus.done_cut;

  // Registers and job queue
  pmd_regs #(
      .NR    (NR),
      .NT_MAX(NT_MAX),
      .CPE   (CPE),
      .DMA   (CPE)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .kbest_clk_force(kbest_clk_force),
      .ctrl           (ctrl),
      .tables         (tables),
      .ring           (ring),
      .fault_queue    (fault_queue),
      .fault_ingest   (fault_ingest),
      .fault_qrd      (fault_qrd),
      .fault_dma      (fault_dma),
      .status         (retired)
  );

  pmd_job_queue #(
      .NR    (NR),
      .NT_MAX(NT_MAX),
      .CPE   (CPE),
      .DMA   (CPE)
  ) u_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctrl     (ctrl),
      .job      (job_bus),
      .abort_bus(abort_bus),
      .status   (retired),
      .fault    (fault_queue)
  );

  // Ingest and RE issue
  pmd_ingest #(
      .NR     (NR),
      .NT_MAX (NT_MAX),
      .Y_W    (Y_W),
      .DMA    (CPE),
      .MIN_RBS(MIN_RBS)
  ) u_ingest (
      .clk        (clk),
      .rst_n      (rst_n),
      .ch         (ch),
      .re         (re),
      .job        (job_bus),
      .flush      (flush),
      .qrd        (qrd_in),
      .info       (info),
      .release_bus(release_bus),
      .fault      (fault_ingest),
      .rebuf      (rebuf)
  );

  pmd_re_issue #(
      .NR         (NR),
      .NT_MAX     (NT_MAX),
      .Y_W        (Y_W),
      .RE_INTERVAL(RE_INTERVAL)
  ) u_re_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .rebuf      (rebuf),
      .info       (info),
      .param      (param),
      .release_bus(release_bus),
      .abort_bus  (abort_bus),
      .re         (re_issued)
  );

  // QRD, selection and R inversion
  pmd_qrd #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) u_qrd (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (qrd_in),
      .out  (qrd_out),
      .fault(fault_qrd)
  );

  pmd_select #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) u_select (
      .clk   (clk),
      .rst_n (rst_n),
      .in    (qrd_out),
      .out   (selected),
      .tables(tables)
  );

  pmd_rinv #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) u_rinv (
      .clk   (clk),
      .rst_n (rst_n),
      .in    (selected),
      .param (param),
      .labels(tables)
  );

  // Matrix-vector engine and LMMSE detector
  pmd_mve #(
      .NR    (NR),
      .NT_MAX(NT_MAX),
      .Y_W   (Y_W)
  ) u_mve (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (re_issued),
      .param(param),
      .out  (estimate)
  );

  pmd_lmmse_llr #(
      .NT_MAX(NT_MAX)
  ) u_lmmse_llr (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (estimate),
      .param(param),
      .out  (lmmse_llr)
  );

  // Gate the K-best clock
  // The enable is a flop of this domain. REs are counted from the RE issue, which is the MVE
  // latency ahead of the tree, and K-best groups from the R inversion input, far ahead of
  // their parameter broadcast.
  pmd_kbest_gate u_kbest_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .re_issue    (re_issued.valid && re_issued.tag.kbest),
      .llr_valid   (kbest_llr.valid),
      .group_take  (selected.valid && selected.ready && selected.kbest),
      .group_param (param.valid && param.kbest),
      .info        (info),
      .info_retimed(kbest_info),
      .enable      (kbest_enable)
  );

  // Hold the clock on in reset, so that every gated flop sees the reset edge
  assign kbest_hold = kbest_clk_force || !rst_n;

  pmd_clock_gate u_kbest_clock_gate (
      .clk         (clk),
      .enable      (kbest_enable),
      .force_enable(kbest_hold),
      .gated_clk   (kbest_clk)
  );

  // K-best search and list LLRs
  pmd_kbest #(
      .NT_MAX     (NT_MAX),
      .RE_INTERVAL(RE_INTERVAL)
  ) u_kbest (
      .clk  (kbest_clk),
      .rst_n(rst_n),
      .in   (estimate),
      .param(param),
      .info (kbest_info),
      .out  (final_list)
  );

  pmd_list_llr #(
      .NT_MAX     (NT_MAX),
      .RE_INTERVAL(RE_INTERVAL)
  ) u_list_llr (
      .clk  (kbest_clk),
      .rst_n(rst_n),
      .in   (final_list),
      .param(param),
      .out  (kbest_llr)
  );

  // Output packer
  pmd_pack #(
      .NT_MAX(NT_MAX),
      .DMA   (CPE)
  ) u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .lmmse      (lmmse_llr),
      .kbest      (kbest_llr),
      .info       (info),
      .param      (param),
      .llr        (llr),
      .status     (group_status),
      .release_bus(release_bus),
      .abort_bus  (abort_bus)
  );

endmodule
