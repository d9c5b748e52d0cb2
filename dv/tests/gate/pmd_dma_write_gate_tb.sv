// DMA write engine gate-level testbench

module pmd_dma_write_gate_tb
  import pmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

    input logic                     start_valid,
    input logic [       SLOT_W-1:0] start_slot,
    input logic                     start_placeholder,
    input logic [     JOB_ID_W-1:0] start_job_id,
    input logic [              3:0] start_layers,
    input logic [              1:0] start_modulation,
    input logic [              2:0] start_group_rbs,
    input logic [GROUP_COUNT_W-1:0] start_group_count,
    input logic [   AXI_ADDR_W-1:0] start_llr_addr,

    input  logic                   llr_tvalid,
    output logic                   llr_tready,
    input  logic [     AXIS_W-1:0] llr_tdata,
    input  logic                   llr_tlast,
    input  logic                   llr_tuser_status,
    input  logic [     SLOT_W-1:0] llr_tuser_slot,
    input  logic [GROUP_IDX_W-1:0] llr_tuser_group_index,

    input logic                  status_valid,
    input logic [    SLOT_W-1:0] status_slot,
    input logic [           3:0] status_code,
    input logic                  status_job_last,
    input logic                  status_kbest,
    input logic [RE_COUNT_W-1:0] status_re_count,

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

  desc_t                      start_desc;
  llr_user_t                  llr_user;
  logic      [  AXI_ID_W-1:0] arid;
  logic      [AXI_ADDR_W-1:0] araddr;
  logic      [           7:0] arlen;
  logic      [           2:0] arsize;
  logic      [           1:0] arburst;
  logic                       arlock;
  logic      [           3:0] arcache;
  logic      [           2:0] arprot;
  logic      [           3:0] arqos;
  logic                       arvalid;
  logic                       rready;

  // Hold the netlist in reset from time zero until the test has driven rst_n low for a
  // clock edge, as the RTL testbench does
  logic                       powered = 1'b0;
  logic                       unit_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) powered <= 1'b1;
  end

  assign unit_rst_n = rst_n && powered;

  // Build the job start and LLR user field as the RTL testbench does
  always_comb begin
    start_desc             = '0;
    start_desc.job_id      = start_job_id;
    start_desc.layers      = start_layers;
    start_desc.modulation  = mod_e'(start_modulation);
    start_desc.group_rbs   = start_group_rbs;
    start_desc.group_count = start_group_count;
    start_desc.llr_addr    = start_llr_addr;
    llr_user.status        = llr_tuser_status;
    llr_user.slot          = llr_tuser_slot;
    llr_user.group_index   = llr_tuser_group_index;
  end

  // The netlist's read side also sees each job start. Its address requests are never
  // taken, so it issues no burst and sends no packet.
  pmd_dma_syn u_dma (
      .clk               (clk),
      .rst_n             (unit_rst_n),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awqos       (m_axi_awqos),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_arid        (arid),
      .m_axi_araddr      (araddr),
      .m_axi_arlen       (arlen),
      .m_axi_arsize      (arsize),
      .m_axi_arburst     (arburst),
      .m_axi_arlock      (arlock),
      .m_axi_arcache     (arcache),
      .m_axi_arprot      (arprot),
      .m_axi_arqos       (arqos),
      .m_axi_arvalid     (arvalid),
      .m_axi_arready     (1'b0),
      .m_axi_rid         ('0),
      .m_axi_rdata       ('0),
      .m_axi_rresp       ('0),
      .m_axi_rlast       (1'b0),
      .m_axi_rvalid      (1'b0),
      .m_axi_rready      (rready),
      .ring_enable       (1'b0),
      .ring_base         ('0),
      .ring_size         ('0),
      .ring_tail         ('0),
      .ring_halted       (1'b0),
      .ring_head_clear   (1'b0),
      .ring_slot_free    (1'b0),
      .ring_submit_accept(1'b0),
      .ring_head         (),
      .ring_halt         (),
      .ring_busy         (),
      .ring_submit_valid (),
      .ring_submit_image (),
      .job_start_valid   (start_valid),
      .job_start_ready   (start_valid),
      .job_desc          (start_desc),
      .job_slot          (start_slot),
      .job_placeholder   (start_placeholder),
      .job_start_withdraw(1'b0),
      .job_pending_valid ('0),
      .job_pending_id    ('0),
      .job_done_valid    (1'b0),
      .job_done_slot     ('0),
      .job_done_cut      (1'b0),
      .job_abort_valid   (1'b0),
      .job_abort_slot    ('0),
      .flush_busy        (),
      .re_room           ('0),
      .channels_held     ('0),
      .ch_tvalid         (),
      .ch_tready         (1'b1),
      .ch_tdata          (),
      .ch_tlast          (),
      .ch_tuser          (),
      .re_tvalid         (),
      .re_tready         (1'b1),
      .re_tdata          (),
      .re_tlast          (),
      .re_tuser          (),
      .llr_tvalid        (llr_tvalid),
      .llr_tready        (llr_tready),
      .llr_tdata         (llr_tdata),
      .llr_tlast         (llr_tlast),
      .llr_tuser         (llr_user),
      .status_valid      (status_valid),
      .status_slot       (status_slot),
      .status_code       (status_code),
      .status_job_last   (status_job_last),
      .status_kbest      (status_kbest),
      .status_re_count   (status_re_count),
      .status_pending    ('0),
      .retired_valid     (retired_valid),
      .retired_slot      (retired_slot),
      .retired_code      (retired_code),
      .retired_job_last  (retired_job_last),
      .retired_kbest     (retired_kbest),
      .retired_re_count  (retired_re_count),
      .retired_pending   (retired_pending),
      .fault_valid       (fault_valid),
      .fault_code        (fault_code),
      .fault_job_id      (fault_job_id),
      .fault_group_index (fault_group_index)
  );

  // Check both sides of the bus, as the RTL testbench checks its write side
  pmd_axi_checker u_axi_checker (
      .clk    (clk),
      .rst_n  (unit_rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock (m_axi_awlock),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awqos  (m_axi_awqos),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arlock (arlock),
      .arcache(arcache),
      .arprot (arprot),
      .arqos  (arqos),
      .arvalid(arvalid),
      .arready(1'b0),
      .rid    ('0),
      .rdata  ('0),
      .rresp  ('0),
      .rlast  (1'b0),
      .rvalid (1'b0),
      .rready (rready)
  );

endmodule
