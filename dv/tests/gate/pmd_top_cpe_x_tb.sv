// CPE reset from X

`timescale 1ns / 1ps

module pmd_top_cpe_x_tb
  import pmd_pkg::*;
;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    psel = 1'b0;
  logic                    penable = 1'b0;
  logic                    pwrite = 1'b0;
  logic [  APB_ADDR_W-1:0] paddr = '0;
  logic [  APB_DATA_W-1:0] pwdata = '0;
  logic [APB_DATA_W/8-1:0] pstrb = '0;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    m_axi_awvalid;
  logic                    m_axi_wvalid;
  logic                    m_axi_bready;
  logic                    m_axi_arvalid;
  logic                    m_axi_rready;
  logic                    irq;

  localparam int unsigned CONTROLS = 8;
  logic [CONTROLS-1:0] controls;
  string names[CONTROLS] = '{
      "pready",
      "pslverr",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "m_axi_arvalid",
      "m_axi_rready",
      "irq"
  };

  assign controls = {
    pready, pslverr, m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready, irq
  };

  pmd_top_cpe u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (3'b000),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .m_axi_awid   (),
      .m_axi_awaddr (),
      .m_axi_awlen  (),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awlock (),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awqos  (),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_wdata  (),
      .m_axi_wstrb  (),
      .m_axi_wlast  (),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b1),
      .m_axi_bid    ('0),
      .m_axi_bresp  ('0),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (),
      .m_axi_araddr (),
      .m_axi_arlen  (),
      .m_axi_arsize (),
      .m_axi_arburst(),
      .m_axi_arlock (),
      .m_axi_arcache(),
      .m_axi_arprot (),
      .m_axi_arqos  (),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_rid    ('0),
      .m_axi_rdata  ('0),
      .m_axi_rresp  ('0),
      .m_axi_rlast  (1'b0),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready),
      .irq          (irq)
  );

  // Write the outputs of one cycle to the trace
  task automatic write_trace(int file);
    $fdisplay(file, "%0t %b %b %b %b %b %b %b %b %b %h", $time, rst_n, pready, pslverr,
              m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready, irq, prdata);
  endtask

  // Run reset, idle cycles and the APB accesses on controls, names and write_trace
  `include "pmd_top_x_bench.svh"

endmodule
