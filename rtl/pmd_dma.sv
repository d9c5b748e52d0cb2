// CPE DMA master

module pmd_dma
  import pmd_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          pmd_axi_if.master    axi,
          pmd_ring_if.dma      ring,
          pmd_job_if.monitor   job,
          pmd_flush_if.dma     flush,
          pmd_axis_if.source   ch,
          pmd_axis_if.source   re,
          pmd_axis_if.sink     llr,
          pmd_status_if.sink   group_status,
          pmd_status_if.source retired,
          pmd_fault_if.source  fault
);

  pmd_axi_if bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_dma_ar_if ring_ar (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_dma_ar_if data_ar (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_dma_r_if ring_r (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_dma_r_if data_r (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_fault_if ring_fault (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_fault_if read_fault (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_fault_if write_fault (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Descriptor ring
  pmd_dma_ring u_ring (
      .clk  (clk),
      .rst_n(rst_n),
      .ring (ring),
      .ar   (ring_ar),
      .r    (ring_r),
      .fault(ring_fault)
  );

  // Group reads and packets
  pmd_dma_read u_read (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job),
      .flush(flush),
      .ar   (data_ar),
      .r    (data_r),
      .ch   (ch),
      .re   (re),
      .fault(read_fault)
  );

  // Read channels
  pmd_dma_arbiter u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .ring_ar(ring_ar),
      .data_ar(data_ar),
      .ring_r (ring_r),
      .data_r (data_r),
      .axi    (bus)
  );

  // LLR and status writes
  pmd_dma_write u_write (
      .clk         (clk),
      .rst_n       (rst_n),
      .axi         (bus),
      .job         (job),
      .llr         (llr),
      .group_status(group_status),
      .retired     (retired),
      .fault       (write_fault)
  );

  // Faults
  pmd_dma_fault_merge u_fault_merge (
      .clk   (clk),
      .rst_n (rst_n),
      .ring  (ring_fault),
      .read  (read_fault),
      .write (write_fault),
      .merged(fault)
  );

  // Connect the units' channels to the master port
  assign axi.awid = bus.awid;
  assign axi.awaddr = bus.awaddr;
  assign axi.awlen = bus.awlen;
  assign axi.awsize = bus.awsize;
  assign axi.awburst = bus.awburst;
  assign axi.awlock = bus.awlock;
  assign axi.awcache = bus.awcache;
  assign axi.awprot = bus.awprot;
  assign axi.awqos = bus.awqos;
  assign axi.awvalid = bus.awvalid;
  assign axi.wdata = bus.wdata;
  assign axi.wstrb = bus.wstrb;
  assign axi.wlast = bus.wlast;
  assign axi.wvalid = bus.wvalid;
  assign axi.bready = bus.bready;
  assign axi.arid = bus.arid;
  assign axi.araddr = bus.araddr;
  assign axi.arlen = bus.arlen;
  assign axi.arsize = bus.arsize;
  assign axi.arburst = bus.arburst;
  assign axi.arlock = bus.arlock;
  assign axi.arcache = bus.arcache;
  assign axi.arprot = bus.arprot;
  assign axi.arqos = bus.arqos;
  assign axi.arvalid = bus.arvalid;
  assign axi.rready = bus.rready;

  assign bus.awready = axi.awready;
  assign bus.wready = axi.wready;
  assign bus.bid = axi.bid;
  assign bus.bresp = axi.bresp;
  assign bus.bvalid = axi.bvalid;
  assign bus.arready = axi.arready;
  assign bus.rid = axi.rid;
  assign bus.rdata = axi.rdata;
  assign bus.rresp = axi.rresp;
  assign bus.rlast = axi.rlast;
  assign bus.rvalid = axi.rvalid;

endmodule
