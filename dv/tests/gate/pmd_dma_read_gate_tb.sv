// DMA read side gate-level testbench

module pmd_dma_read_gate_tb
  import pmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4 read channels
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

    // Ring registers and descriptor submit
    input  logic                             ring_enable,
    input  logic [           AXI_ADDR_W-1:0] ring_base,
    input  logic [         RING_INDEX_W-1:0] ring_size,
    input  logic [         RING_INDEX_W-1:0] ring_tail,
    input  logic                             ring_halted,
    input  logic                             ring_slot_free,
    input  logic                             ring_submit_accept,
    input  logic                             ring_head_clear,
    output logic [         RING_INDEX_W-1:0] ring_head,
    output logic                             ring_halt,
    output logic                             ring_busy,
    output logic                             ring_submit_valid,
    output logic [DESC_WORDS*APB_DATA_W-1:0] ring_submit_image,

    // Job starts and aborts
    input  logic                       job_start_valid,
    input  logic                       job_start_ready,
    input  logic [       JOB_ID_W-1:0] job_id,
    input  logic [                3:0] job_layers,
    input  logic [                2:0] job_group_rbs,
    input  logic [  GROUP_COUNT_W-1:0] job_group_count,
    input  logic [     AXI_ADDR_W-1:0] job_channel_addr,
    input  logic [     AXI_ADDR_W-1:0] job_re_addr,
    input  logic [         SLOT_W-1:0] job_slot,
    input  logic                       job_placeholder,
    input  logic                       job_abort_valid,
    input  logic [         SLOT_W-1:0] job_abort_slot,
    output logic                       flush_busy,
    input  logic [         RE_BUF_W:0] re_room,
    input  logic [CHANNELS_HELD_W-1:0] channels_held,

    // Packet streams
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

    // Write-side fault into the merge, and the merged fault
    input  logic                   write_fault_valid,
    input  logic [            3:0] write_fault_code,
    input  logic [   JOB_ID_W-1:0] write_fault_job_id,
    input  logic [GROUP_IDX_W-1:0] write_fault_group_index,
    output logic                   fault_valid,
    output logic [            3:0] fault_code,
    output logic [   JOB_ID_W-1:0] fault_job_id,
    output logic [GROUP_IDX_W-1:0] fault_group_index
);

  desc_t job_desc;

  // Hold the netlist in reset from time zero until the test has driven rst_n low for a
  // clock edge, as the RTL testbench does
  logic  powered = 1'b0;
  logic  unit_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) powered <= 1'b1;
  end

  assign unit_rst_n = rst_n && powered;

  // Build the descriptor as the RTL testbench does
  always_comb begin
    job_desc              = '0;
    job_desc.job_id       = job_id;
    job_desc.layers       = job_layers;
    job_desc.group_rbs    = job_group_rbs;
    job_desc.group_count  = job_group_count;
    job_desc.channel_addr = job_channel_addr;
    job_desc.re_addr      = job_re_addr;
  end

  // The netlist has its own write side, so the write fault inputs go nowhere and the
  // fault merge sees only read and ring faults. The write channels stay idle.
  pmd_dma_syn u_dma (
      .clk               (clk),
      .rst_n             (unit_rst_n),
      .m_axi_awid        (),
      .m_axi_awaddr      (),
      .m_axi_awlen       (),
      .m_axi_awsize      (),
      .m_axi_awburst     (),
      .m_axi_awlock      (),
      .m_axi_awcache     (),
      .m_axi_awprot      (),
      .m_axi_awqos       (),
      .m_axi_awvalid     (),
      .m_axi_awready     (1'b1),
      .m_axi_wdata       (),
      .m_axi_wstrb       (),
      .m_axi_wlast       (),
      .m_axi_wvalid      (),
      .m_axi_wready      (1'b1),
      .m_axi_bid         ('0),
      .m_axi_bresp       ('0),
      .m_axi_bvalid      (1'b0),
      .m_axi_bready      (),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arqos       (m_axi_arqos),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .ring_enable       (ring_enable),
      .ring_base         (ring_base),
      .ring_size         (ring_size),
      .ring_tail         (ring_tail),
      .ring_halted       (ring_halted),
      .ring_head_clear   (ring_head_clear),
      .ring_slot_free    (ring_slot_free),
      .ring_submit_accept(ring_submit_accept),
      .ring_head         (ring_head),
      .ring_halt         (ring_halt),
      .ring_busy         (ring_busy),
      .ring_submit_valid (ring_submit_valid),
      .ring_submit_image (ring_submit_image),
      .job_start_valid   (job_start_valid),
      .job_start_ready   (job_start_ready),
      .job_desc          (job_desc),
      .job_slot          (job_slot),
      .job_placeholder   (job_placeholder),
      .job_start_withdraw(1'b0),
      .job_pending_valid ('0),
      .job_pending_id    ('0),
      .job_done_valid    (1'b0),
      .job_done_slot     ('0),
      .job_done_cut      (1'b0),
      .job_abort_valid   (job_abort_valid),
      .job_abort_slot    (job_abort_slot),
      .flush_busy        (flush_busy),
      .re_room           (re_room),
      .channels_held     (channels_held),
      .ch_tvalid         (ch_tvalid),
      .ch_tready         (ch_tready),
      .ch_tdata          (ch_tdata),
      .ch_tlast          (ch_tlast),
      .ch_tuser          (ch_tuser),
      .re_tvalid         (re_tvalid),
      .re_tready         (re_tready),
      .re_tdata          (re_tdata),
      .re_tlast          (re_tlast),
      .re_tuser          (re_tuser),
      .llr_tvalid        (1'b0),
      .llr_tready        (),
      .llr_tdata         ('0),
      .llr_tlast         (1'b0),
      .llr_tuser         ('0),
      .status_valid      (1'b0),
      .status_slot       ('0),
      .status_code       ('0),
      .status_job_last   (1'b0),
      .status_kbest      (1'b0),
      .status_re_count   ('0),
      .status_pending    ('0),
      .retired_valid     (),
      .retired_slot      (),
      .retired_code      (),
      .retired_job_last  (),
      .retired_kbest     (),
      .retired_re_count  (),
      .retired_pending   (),
      .fault_valid       (fault_valid),
      .fault_code        (fault_code),
      .fault_job_id      (fault_job_id),
      .fault_group_index (fault_group_index)
  );

endmodule
