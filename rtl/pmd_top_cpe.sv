// CPE top

module pmd_top_cpe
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

    input  logic [AXI_ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,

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

    output logic irq
);

  pmd_axi_if axi (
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

  pmd_job_if job (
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

  // AXI4 master pins
  pmd_axi_write_port u_axi_write_port (
      .axi          (axi),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready)
  );

  pmd_axi_read_port u_axi_read_port (
      .axi          (axi),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  pmd_core #(
      .NR         (NR_CPE),
      .NT_MAX     (NT_MAX_CPE),
      .Y_W        (Y_W_CPE),
      .RE_INTERVAL(RE_INTERVAL_CPE),
      .MIN_RBS    (MIN_RBS_CPE),
      .CPE        (1'b1)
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
      .group_status(group_status),
      .retired     (retired),
      .ring        (ring),
      .fault_dma   (fault_dma)
  );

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
      .fault       (fault_dma)
  );

endmodule
