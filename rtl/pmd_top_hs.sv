// Handset top

module pmd_top_hs
  import pmd_pkg::*;
(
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

    input  logic              ch_tvalid,
    output logic              ch_tready,
    input  logic [AXIS_W-1:0] ch_tdata,
    input  logic              ch_tlast,

    input  logic              re_tvalid,
    output logic              re_tready,
    input  logic [AXIS_W-1:0] re_tdata,
    input  logic              re_tlast,

    output logic              llr_tvalid,
    input  logic              llr_tready,
    output logic [AXIS_W-1:0] llr_tdata,
    output logic              llr_tlast,
    output logic              llr_tuser,

    output logic irq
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

  pmd_job_if job (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // A status beat has left the block once it leaves the core, so one instance
  // serves both status ports
  pmd_status_if status (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_ring_if ring (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_flush_if flush (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_fault_if fault_dma (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Map the input streams
  assign ch.tvalid = ch_tvalid;
  assign ch.tdata  = ch_tdata;
  assign ch.tlast  = ch_tlast;
  assign ch.tuser  = 1'b0;
  assign ch_tready = ch.tready;

  assign re.tvalid = re_tvalid;
  assign re.tdata  = re_tdata;
  assign re.tlast  = re_tlast;
  assign re.tuser  = 1'b0;
  assign re_tready = re.tready;

  // Map the LLR stream, keeping only the status marker of the sideband
  llr_user_t llr_user;

  assign llr_user   = llr_user_t'(llr.tuser);
  assign llr_tvalid = llr.tvalid;
  assign llr_tdata  = llr.tdata;
  assign llr_tlast  = llr.tlast;
  assign llr_tuser  = llr_user.status;
  assign llr.tready = llr_tready;

  // The slot and group index serve only the CPE DMA
  logic unused_sideband;
  assign unused_sideband       = ^{llr_user.slot, llr_user.group_index};

  // Tie off the descriptor ring and DMA faults, which only the CPE build has
  assign ring.head             = '0;
  assign ring.halt             = 1'b0;
  assign ring.busy             = 1'b0;
  assign ring.submit_valid     = 1'b0;
  assign ring.submit_image     = '0;
  assign fault_dma.valid       = 1'b0;
  assign fault_dma.code        = FAULT_NONE;
  assign fault_dma.job_id      = '0;
  assign fault_dma.group_index = '0;

  // Without a DMA an abort has nothing to flush, so ingest ends the job at once
  assign flush.busy            = 1'b0;

  // No DMA paces its reads by the RE buffer room or the groups held
  logic unused_re_room;
  assign unused_re_room = ^{flush.re_room, flush.channels_held};

  pmd_core #(
      .NR         (NR_HS),
      .NT_MAX     (NT_MAX_HS),
      .Y_W        (Y_W_HS),
      .RE_INTERVAL(RE_INTERVAL_HS),
      .MIN_RBS    (MIN_RBS_HS),
      .CPE        (1'b0)
  ) u_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq),
      .ch          (ch),
      .re          (re),
      .llr         (llr),
      .job         (job),
      .flush       (flush),
      .group_status(status),
      .retired     (status),
      .ring        (ring),
      .fault_dma   (fault_dma)
  );

endmodule
