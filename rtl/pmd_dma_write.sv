// DMA write engine

module pmd_dma_write
  import pmd_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          pmd_axi_if.write_master axi,
          pmd_job_if.monitor      job,
          pmd_axis_if.sink        llr,
          pmd_status_if.sink      group_status,
          pmd_status_if.source    retired,
          pmd_fault_if.source     fault
);

  // Four groups cover a group in progress and two waiting on responses, and
  // 64 words hold four full bursts.
  localparam int unsigned GROUPS = 4;
  localparam int unsigned BUFFER_WORDS = 64;

  pmd_dma_group_if #(
      .GROUPS(GROUPS)
  ) u_group (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_dma_burst_if #(
      .GROUPS(GROUPS)
  ) u_burst (
      .clk  (clk),
      .rst_n(rst_n)
  );

  pmd_dma_buffer_if #(
      .WORDS(BUFFER_WORDS)
  ) u_buffer (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Pair LLR beats and address the groups
  pmd_dma_write_pack #(
      .GROUPS      (GROUPS),
      .BUFFER_WORDS(BUFFER_WORDS)
  ) u_pack (
      .clk   (clk),
      .rst_n (rst_n),
      .job   (job),
      .llr   (llr),
      .group (u_group),
      .buffer(u_buffer)
  );

  // Buffer the write data
  pmd_ram_1r1w #(
      .DEPTH(BUFFER_WORDS),
      .WIDTH(AXI_DATA_W)
  ) u_buffer_ram (
      .clk          (clk),
      .write_enable (u_buffer.write_enable),
      .write_address(u_buffer.write_address),
      .write_data   (u_buffer.write_data),
      .read_enable  (u_buffer.read_enable),
      .read_address (u_buffer.read_address),
      .read_data    (u_buffer.read_data)
  );

  // Issue bursts
  pmd_dma_write_burst #(
      .GROUPS      (GROUPS),
      .BUFFER_WORDS(BUFFER_WORDS)
  ) u_issue (
      .clk   (clk),
      .rst_n (rst_n),
      .axi   (axi),
      .group (u_group),
      .burst (u_burst),
      .buffer(u_buffer)
  );

  // Track responses and retire groups
  pmd_dma_write_track #(
      .GROUPS(GROUPS)
  ) u_track (
      .clk         (clk),
      .rst_n       (rst_n),
      .group       (u_group),
      .burst       (u_burst),
      .group_status(group_status),
      .retired     (retired),
      .fault       (fault)
  );

endmodule
