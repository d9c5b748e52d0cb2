// DMA packet stream checker

module pmd_dma_read_checker #(
    parameter int unsigned DEPTH = 32,
    parameter logic [1:0] PACKET_TYPE = 2'd0,
    localparam int unsigned POINTER_W = $clog2(DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    // Packet stream
    input logic                       tvalid,
    input logic                       tready,
    input logic [pmd_pkg::AXIS_W-1:0] tdata,
    input logic                       tlast,
    input logic                       tuser,

    // Buffer
    input logic [pmd_pkg::DMA_BUFFER_COUNT_W-1:0] reserved,
    input logic [                  POINTER_W-1:0] write_pointer,
    input logic [                  POINTER_W-1:0] read_pointer,
    input logic                                   write_valid,
    input logic                                   reserve_valid,
    input logic [       pmd_pkg::DMA_BURST_W-1:0] reserve_beats,
    input logic [pmd_pkg::DMA_BUFFER_COUNT_W-1:0] room,
    input logic                                   cut
);

  import pmd_pkg::*;

  logic                    in_packet;
  logic    [         15:0] beats_left;
  logic                    handshake;
  header_t                 header;
  logic    [POINTER_W-1:0] occupancy;

  assign handshake = tvalid && tready;
  assign header = header_t'(tdata);
  assign occupancy = write_pointer - read_pointer;

  // Follow the framing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet  <= 1'b0;
      beats_left <= '0;
    end else if (handshake) begin
      if (!in_packet) begin
        in_packet  <= !tlast;
        beats_left <= header.beats;
      end else begin
        in_packet  <= !tlast;
        beats_left <= beats_left - 1'b1;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || $time == 0);

  // Header beat
  a_header_type :
  assert property (handshake && !in_packet |-> header.pkt_type == pkt_type_e'(PACKET_TYPE))
  else $error("header of type %0d on a stream of type %0d", header.pkt_type, PACKET_TYPE);

  a_header_payload :
  assert property (handshake && !in_packet |-> header.beats != '0 && !tlast && !tuser)
  else $error("header beat with no payload or with tlast");

  // Payload beats and tlast
  a_tlast_on_last :
  assert property (handshake && in_packet |-> tlast == (beats_left == 16'd1))
  else $error("tlast %0d with %0d payload beats left", tlast, beats_left);

  a_tuser_on_tlast :
  assert property (tvalid && tuser |-> tlast)
  else $error("tuser away from tlast");

  a_beat_held :
  assert property (tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ) && $stable(
      tuser
  ))
  else $error("stream beat changed before it was taken");

  // Buffer never over-committed
  a_reserved_bound :
  assert property (reserved <= DMA_BUFFER_COUNT_W'(DEPTH))
  else $error("%0d beats reserved in a buffer of %0d", reserved, DEPTH);

  a_reserve_fits :
  assert property (reserve_valid |-> DMA_BUFFER_COUNT_W'(reserve_beats) <= room)
  else $error("burst of %0d beats reserved with room for %0d", reserve_beats, room);

  a_arrived_reserved :
  assert property (DMA_BUFFER_COUNT_W'(occupancy) <= reserved)
  else $error("%0d beats arrived with %0d reserved", occupancy, reserved);

  a_write_reserved :
  assert property (write_valid |-> DMA_BUFFER_COUNT_W'(occupancy) < reserved)
  else $error("read data written with no space reserved for it");

  a_no_reserve_when_cut :
  assert property (cut |-> !reserve_valid)
  else $error("buffer reserved while the stream drains");

  // An abort flush ends only with the begun packet sent whole and nothing left to arrive
  a_flush_end_clean :
  assert property ($fell(cut) |-> !in_packet && !tvalid && occupancy == '0 && reserved == '0)
  else $error("abort flush ended inside a packet or with read data still due");

  // Cover a packet end with a read error and an abort drain
  c_error_packet :
  cover property (handshake && tlast && tuser);

  c_cut :
  cover property (cut && in_packet);

endmodule
