// DMA synthesis wrapper

module pmd_dma_syn
  import pmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4 master
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // Ring registers
    input  logic                             ring_enable,
    input  logic [           AXI_ADDR_W-1:0] ring_base,
    input  logic [         RING_INDEX_W-1:0] ring_size,
    input  logic [         RING_INDEX_W-1:0] ring_tail,
    input  logic                             ring_halted,
    input  logic                             ring_head_clear,
    input  logic                             ring_slot_free,
    input  logic                             ring_submit_accept,
    output logic [         RING_INDEX_W-1:0] ring_head,
    output logic                             ring_halt,
    output logic                             ring_busy,
    output logic                             ring_submit_valid,
    output logic [DESC_WORDS*APB_DATA_W-1:0] ring_submit_image,

    // Job starts and aborts
    input logic                      job_start_valid,
    input logic                      job_start_ready,
    input logic [ $bits(desc_t)-1:0] job_desc,
    input logic [        SLOT_W-1:0] job_slot,
    input logic                      job_placeholder,
    input logic                      job_start_withdraw,
    input logic [         SLOTS-1:0] job_pending_valid,
    input logic [SLOTS*JOB_ID_W-1:0] job_pending_id,
    input logic                      job_done_valid,
    input logic [        SLOT_W-1:0] job_done_slot,
    input logic                      job_done_cut,
    input logic                      job_abort_valid,
    input logic [        SLOT_W-1:0] job_abort_slot,

    output logic                       flush_busy,
    input  logic [         RE_BUF_W:0] re_room,
    input  logic [CHANNELS_HELD_W-1:0] channels_held,

    // Packet streams to ingest
    output logic              ch_tvalid,
    input  logic              ch_tready,
    output logic [AXIS_W-1:0] ch_tdata,
    output logic              ch_tlast,
    output logic              ch_tuser,
    output logic              re_tvalid,
    input  logic              re_tready,
    output logic [AXIS_W-1:0] re_tdata,
    output logic              re_tlast,
    output logic              re_tuser,

    // LLR stream from the packer
    input  logic                  llr_tvalid,
    output logic                  llr_tready,
    input  logic [    AXIS_W-1:0] llr_tdata,
    input  logic                  llr_tlast,
    input  logic [LLR_USER_W-1:0] llr_tuser,

    // Group status in and out
    input  logic                  status_valid,
    input  logic [    SLOT_W-1:0] status_slot,
    input  logic [           3:0] status_code,
    input  logic                  status_job_last,
    input  logic                  status_kbest,
    input  logic [RE_COUNT_W-1:0] status_re_count,
    input  logic [     SLOTS-1:0] status_pending,
    output logic                  retired_valid,
    output logic [    SLOT_W-1:0] retired_slot,
    output logic [           3:0] retired_code,
    output logic                  retired_job_last,
    output logic                  retired_kbest,
    output logic [RE_COUNT_W-1:0] retired_re_count,
    output logic [     SLOTS-1:0] retired_pending,

    output logic                   fault_valid,
    output logic [            3:0] fault_code,
    output logic [   JOB_ID_W-1:0] fault_job_id,
    output logic [GROUP_IDX_W-1:0] fault_group_index
);

  pmd_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_ring_if ring (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_job_if job (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_flush_if flush (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_axis_if #(
      .DATA_W(AXIS_W),
      .USER_W(1)
  ) ch (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_axis_if #(
      .DATA_W(AXIS_W),
      .USER_W(1)
  ) re (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_axis_if #(
      .DATA_W(AXIS_W),
      .USER_W(LLR_USER_W)
  ) llr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_status_if group_status (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_status_if retired (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_fault_if fault (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Map the AXI4 master
  pmd_axi_write_port u_axi_write_port (
      .axi(axi),
      .*
  );

  pmd_axi_read_port u_axi_read_port (
      .axi(axi),
      .*
  );

  // Map the ring registers
  assign ring.enable        = ring_enable;
  assign ring.base          = ring_base;
  assign ring.size          = ring_size;
  assign ring.tail          = ring_tail;
  assign ring.halted        = ring_halted;
  assign ring.head_clear    = ring_head_clear;
  assign ring.slot_free     = ring_slot_free;
  assign ring.submit_accept = ring_submit_accept;
  assign ring_head          = ring.head;
  assign ring_halt          = ring.halt;
  assign ring_busy          = ring.busy;
  assign ring_submit_valid  = ring.submit_valid;
  assign ring_submit_image  = ring.submit_image;

  // Map the job interface
  assign job.start_valid    = job_start_valid;
  assign job.start_ready    = job_start_ready;
  assign job.desc           = desc_t'(job_desc);
  assign job.slot           = job_slot;
  assign job.placeholder    = job_placeholder;
  assign job.start_withdraw = job_start_withdraw;
  assign job.pending_valid  = job_pending_valid;
  assign job.done_valid     = job_done_valid;
  assign job.done_slot      = job_done_slot;
  assign job.done_cut       = job_done_cut;
  assign job.abort_valid    = job_abort_valid;
  assign job.abort_slot     = job_abort_slot;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      job.pending_id[slot] = job_pending_id[slot*JOB_ID_W+:JOB_ID_W];
    end
  end

  assign flush_busy            = flush.busy;
  assign flush.re_room         = re_room;
  assign flush.channels_held   = channels_held;

  // Map the streams
  assign ch_tvalid             = ch.tvalid;
  assign ch.tready             = ch_tready;
  assign ch_tdata              = ch.tdata;
  assign ch_tlast              = ch.tlast;
  assign ch_tuser              = ch.tuser[0];
  assign re_tvalid             = re.tvalid;
  assign re.tready             = re_tready;
  assign re_tdata              = re.tdata;
  assign re_tlast              = re.tlast;
  assign re_tuser              = re.tuser[0];
  assign llr.tvalid            = llr_tvalid;
  assign llr_tready            = llr.tready;
  assign llr.tdata             = llr_tdata;
  assign llr.tlast             = llr_tlast;
  assign llr.tuser             = llr_tuser;

  // Map the group status
  assign group_status.valid    = status_valid;
  assign group_status.slot     = status_slot;
  assign group_status.code     = grp_code_e'(status_code);
  assign group_status.job_last = status_job_last;
  assign group_status.kbest    = status_kbest;
  assign group_status.re_count = status_re_count;
  assign group_status.pending  = status_pending;
  assign retired_valid         = retired.valid;
  assign retired_slot          = retired.slot;
  assign retired_code          = retired.code;
  assign retired_job_last      = retired.job_last;
  assign retired_kbest         = retired.kbest;
  assign retired_re_count      = retired.re_count;
  assign retired_pending       = retired.pending;

  assign fault_valid           = fault.valid;
  assign fault_code            = fault.code;
  assign fault_job_id          = fault.job_id;
  assign fault_group_index     = fault.group_index;

  pmd_dma u_dma (
      .clk         (clk),
      .rst_n       (rst_n),
      .axi_read    (axi),
      .axi_write   (axi),
      .ring        (ring),
      .job         (job),
      .flush       (flush),
      .ch          (ch),
      .re          (re),
      .llr         (llr),
      .group_status(group_status),
      .retired     (retired),
      .fault       (fault)
  );

endmodule
