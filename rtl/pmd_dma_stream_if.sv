// DMA read engine to one packet stream buffer

interface pmd_dma_stream_if (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  // Packet to send, pushed with its first burst
  logic                          packet_valid;
  logic [          JOB_ID_W-1:0] packet_job_id;
  logic [       GROUP_IDX_W-1:0] packet_group_index;
  logic [DMA_PACKET_BEATS_W-1:0] packet_beats;
  logic                          packet_full;

  // Packets queued or being sent
  logic [     DMA_PACKETS_W-1:0] packets;

  // Buffer space taken by a burst when it is issued
  logic                          reserve_valid;
  logic [       DMA_BURST_W-1:0] reserve_beats;
  logic [DMA_BUFFER_COUNT_W-1:0] room;

  // Read data of the stream's bursts, in issue order
  logic                          write_valid;
  logic [        AXI_DATA_W-1:0] write_data;
  logic                          write_error;

  // Abort drain: finish the packet begun, drop the rest
  logic                          cut;
  logic                          drained;

  modport engine(
      output packet_valid,
      output packet_job_id,
      output packet_group_index,
      output packet_beats,
      output reserve_valid,
      output reserve_beats,
      output write_valid,
      output write_data,
      output write_error,
      output cut,
      input packet_full,
      input packets,
      input room,
      input drained
  );

  modport stream(
      input packet_valid,
      input packet_job_id,
      input packet_group_index,
      input packet_beats,
      input reserve_valid,
      input reserve_beats,
      input write_valid,
      input write_data,
      input write_error,
      input cut,
      output packet_full,
      output packets,
      output room,
      output drained
  );

endinterface
