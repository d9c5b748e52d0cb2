// CPE DMA master

module pmd_dma
  import pmd_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          pmd_axi_if.read_master  axi_read,
          pmd_axi_if.write_master axi_write,
          pmd_ring_if.dma         ring,
          pmd_job_if.monitor      job,
          pmd_flush_if.dma        flush,
          pmd_axis_if.source      ch,
          pmd_axis_if.source      re,
          pmd_axis_if.sink        llr,
          pmd_status_if.sink      group_status,
          pmd_status_if.source    retired,
          pmd_fault_if.source     fault
);

  pmd_fault_if write_fault (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Descriptors, group reads and faults
  pmd_dma_read_side u_read_side (
      .clk        (clk),
      .rst_n      (rst_n),
      .axi        (axi_read),
      .ring       (ring),
      .job        (job),
      .flush      (flush),
      .ch         (ch),
      .re         (re),
      .write_fault(write_fault),
      .fault      (fault)
  );

  // LLR and status writes
  pmd_dma_write u_write (
      .clk         (clk),
      .rst_n       (rst_n),
      .axi         (axi_write),
      .job         (job),
      .llr         (llr),
      .group_status(group_status),
      .retired     (retired),
      .fault       (write_fault)
  );

endmodule
