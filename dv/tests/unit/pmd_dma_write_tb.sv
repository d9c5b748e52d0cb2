// DMA write engine test top

module pmd_dma_write_tb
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

  // Hold the unit in reset from time zero until the test has driven rst_n low for a
  // clock edge, because the checkers would otherwise judge the random state before it.
  logic powered = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) powered <= 1'b1;
  end

  assign unit_rst_n = rst_n && powered;

  desc_t     start_desc;
  llr_user_t llr_user;

  pmd_axi_if u_axi (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  pmd_job_if u_job (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  pmd_axis_if #(
      .DATA_W(AXIS_W),
      .USER_W(LLR_USER_W)
  ) u_llr (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  pmd_status_if u_group_status (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  pmd_status_if u_retired (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  pmd_fault_if u_fault (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );

  // Write channels
  pmd_axi_write_port u_axi_write_port (
      .axi(u_axi),
      .*
  );

  // Read channels stay idle, with rready as the read side drives it
  assign u_axi.arid    = '0;
  assign u_axi.araddr  = '0;
  assign u_axi.arlen   = '0;
  assign u_axi.arsize  = '0;
  assign u_axi.arburst = '0;
  assign u_axi.arlock  = 1'b0;
  assign u_axi.arcache = '0;
  assign u_axi.arprot  = '0;
  assign u_axi.arqos   = '0;
  assign u_axi.arvalid = 1'b0;
  assign u_axi.arready = 1'b0;
  assign u_axi.rid     = '0;
  assign u_axi.rdata   = '0;
  assign u_axi.rresp   = '0;
  assign u_axi.rlast   = 1'b0;
  assign u_axi.rvalid  = 1'b0;
  assign u_axi.rready  = unit_rst_n;

  // Job start as the queue hands it to ingest
  always_comb begin
    start_desc             = '0;
    start_desc.job_id      = start_job_id;
    start_desc.layers      = start_layers;
    start_desc.modulation  = mod_e'(start_modulation);
    start_desc.group_rbs   = start_group_rbs;
    start_desc.group_count = start_group_count;
    start_desc.llr_addr    = start_llr_addr;
  end

  assign u_job.start_valid    = start_valid;
  assign u_job.start_ready    = start_valid;
  assign u_job.desc           = start_desc;
  assign u_job.slot           = start_slot;
  assign u_job.placeholder    = start_placeholder;
  assign u_job.start_withdraw = 1'b0;
  assign u_job.pending_valid  = '0;
  assign u_job.abort_valid    = 1'b0;
  assign u_job.abort_slot     = '0;
  assign u_job.done_valid     = 1'b0;
  assign u_job.done_slot      = '0;
  assign u_job.done_cut       = 1'b0;
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      u_job.pending_id[slot] = '0;
    end
  end

  // LLR stream from the packer
  always_comb begin
    llr_user.status      = llr_tuser_status;
    llr_user.slot        = llr_tuser_slot;
    llr_user.group_index = llr_tuser_group_index;
  end

  assign u_llr.tvalid            = llr_tvalid;
  assign llr_tready              = u_llr.tready;
  assign u_llr.tdata             = llr_tdata;
  assign u_llr.tlast             = llr_tlast;
  assign u_llr.tuser             = llr_user;

  // Group status from the packer
  assign u_group_status.valid    = status_valid;
  assign u_group_status.slot     = status_slot;
  assign u_group_status.code     = grp_code_e'(status_code);
  assign u_group_status.job_last = status_job_last;
  assign u_group_status.kbest    = status_kbest;
  assign u_group_status.re_count = status_re_count;
  assign u_group_status.pending  = '0;

  // Retired groups and faults
  assign retired_valid           = u_retired.valid;
  assign retired_slot            = u_retired.slot;
  assign retired_code            = u_retired.code;
  assign retired_job_last        = u_retired.job_last;
  assign retired_kbest           = u_retired.kbest;
  assign retired_re_count        = u_retired.re_count;
  assign retired_pending         = u_retired.pending;
  assign fault_valid             = u_fault.valid;
  assign fault_code              = u_fault.code;
  assign fault_job_id            = u_fault.job_id;
  assign fault_group_index       = u_fault.group_index;

  pmd_dma_write u_dut (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .axi         (u_axi),
      .job         (u_job),
      .llr         (u_llr),
      .group_status(u_group_status),
      .retired     (u_retired),
      .fault       (u_fault)
  );

  // Check the master side of the bus, as the bind on the CPE DMA does
  pmd_axi_checker u_axi_checker (
      .clk    (clk),
      .rst_n  (unit_rst_n),
      .awid   (u_axi.awid),
      .awaddr (u_axi.awaddr),
      .awlen  (u_axi.awlen),
      .awsize (u_axi.awsize),
      .awburst(u_axi.awburst),
      .awlock (u_axi.awlock),
      .awcache(u_axi.awcache),
      .awprot (u_axi.awprot),
      .awqos  (u_axi.awqos),
      .awvalid(u_axi.awvalid),
      .awready(u_axi.awready),
      .wdata  (u_axi.wdata),
      .wstrb  (u_axi.wstrb),
      .wlast  (u_axi.wlast),
      .wvalid (u_axi.wvalid),
      .wready (u_axi.wready),
      .bid    (u_axi.bid),
      .bresp  (u_axi.bresp),
      .bvalid (u_axi.bvalid),
      .bready (u_axi.bready),
      .arid   (u_axi.arid),
      .araddr (u_axi.araddr),
      .arlen  (u_axi.arlen),
      .arsize (u_axi.arsize),
      .arburst(u_axi.arburst),
      .arlock (u_axi.arlock),
      .arcache(u_axi.arcache),
      .arprot (u_axi.arprot),
      .arqos  (u_axi.arqos),
      .arvalid(u_axi.arvalid),
      .arready(u_axi.arready),
      .rid    (u_axi.rid),
      .rdata  (u_axi.rdata),
      .rresp  (u_axi.rresp),
      .rlast  (u_axi.rlast),
      .rvalid (u_axi.rvalid),
      .rready (u_axi.rready)
  );

endmodule
