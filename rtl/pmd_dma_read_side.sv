// CPE DMA read side

module pmd_dma_read_side
  import pmd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          pmd_axi_if.read_master axi,
          pmd_ring_if.dma        ring,
          pmd_job_if.monitor     job,
          pmd_flush_if.dma       flush,
          pmd_axis_if.source     ch,
          pmd_axis_if.source     re,
          pmd_fault_if.sink      write_fault,
          pmd_fault_if.source    fault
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
      .axi    (axi)
  );

  // Faults of both sides
  pmd_dma_fault_merge u_fault_merge (
      .clk   (clk),
      .rst_n (rst_n),
      .ring  (ring_fault),
      .read  (read_fault),
      .write (write_fault),
      .merged(fault)
  );

endmodule
