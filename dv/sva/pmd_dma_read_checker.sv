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
    input logic                                   cut,
    input logic                                   drained
);

  import pmd_pkg::*;

  logic                    reset_seen;
  logic                    checking;
  logic                    in_packet;
  logic    [         15:0] beats_left;
  logic                    handshake;
  header_t                 header;
  logic    [POINTER_W-1:0] occupancy;

  // Beat offered last cycle and not taken
  logic                    held;
  logic    [   AXIS_W-1:0] held_data;
  logic                    held_last;
  logic                    held_user;

  // Check expressions, one per property
  logic                    header_type_ok;
  logic                    header_payload_ok;
  logic                    tlast_ok;
  logic                    tuser_ok;
  logic                    beat_held_ok;
  logic                    reserved_ok;
  logic                    reserve_fits_ok;
  logic                    arrived_ok;
  logic                    write_ok;
  logic                    cut_ok;
  logic                    cut_before;
  logic                    flush_end_ok;

  // Cycles that ingest was ready while the stream drained with every read answered.
  // The begun packet's header and payload take 1 + 2 * DMA_PACKET_BEATS_MAX
  // cycles at most, and dropping the rest of the buffer DEPTH more.
  localparam int unsigned DRAIN_LIMIT = 1 + 2 * DMA_PACKET_BEATS_MAX + DEPTH;

  logic       settled;
  logic [8:0] drain_cycles;
  logic       drain_ok;

  // Check only once a reset has been seen, since flops start random in simulation
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checking  = rst_n && reset_seen;
  assign handshake = tvalid && tready;
  assign header    = header_t'(tdata);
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

  always_ff @(posedge clk) begin
    held      <= rst_n && tvalid && !tready;
    held_data <= tdata;
    held_last <= tlast;
    held_user <= tuser;
  end

  assign header_type_ok = !(handshake && !in_packet) || header.pkt_type == pkt_type_e'(PACKET_TYPE);
  assign header_payload_ok = !(handshake && !in_packet) || header.beats != '0 && !tlast && !tuser;
  assign tlast_ok = !(handshake && in_packet) || tlast == (beats_left == 16'd1);
  assign tuser_ok = !(tvalid && tuser) || tlast;
  assign beat_held_ok = !held ||
      tvalid && tdata == held_data && tlast == held_last && tuser == held_user;
  assign reserved_ok = reserved <= DMA_BUFFER_COUNT_W'(DEPTH);
  assign reserve_fits_ok = !reserve_valid || DMA_BUFFER_COUNT_W'(reserve_beats) <= room;
  assign arrived_ok = DMA_BUFFER_COUNT_W'(occupancy) <= reserved;
  assign write_ok = !write_valid || DMA_BUFFER_COUNT_W'(occupancy) < reserved;
  assign cut_ok = !cut || !reserve_valid;

  // Header beat
  a_header_type :
  assert property (@(posedge clk) !checking || header_type_ok)
  else $error("header of type %0d on a stream of type %0d", header.pkt_type, PACKET_TYPE);

  a_header_payload :
  assert property (@(posedge clk) !checking || header_payload_ok)
  else $error("header beat with no payload or with tlast");

  // Payload beats and tlast
  a_tlast_on_last :
  assert property (@(posedge clk) !checking || tlast_ok)
  else $error("tlast %0d with %0d payload beats left", tlast, beats_left);

  a_tuser_on_tlast :
  assert property (@(posedge clk) !checking || tuser_ok)
  else $error("tuser away from tlast");

  a_beat_held :
  assert property (@(posedge clk) !checking || beat_held_ok)
  else $error("stream beat changed before it was taken");

  // Buffer never over-committed
  a_reserved_bound :
  assert property (@(posedge clk) !checking || reserved_ok)
  else $error("%0d beats reserved in a buffer of %0d", reserved, DEPTH);

  a_reserve_fits :
  assert property (@(posedge clk) !checking || reserve_fits_ok)
  else $error("burst of %0d beats reserved with room for %0d", reserve_beats, room);

  a_arrived_reserved :
  assert property (@(posedge clk) !checking || arrived_ok)
  else $error("%0d beats arrived with %0d reserved", occupancy, reserved);

  a_write_reserved :
  assert property (@(posedge clk) !checking || write_ok)
  else $error("read data written with no space reserved for it");

  a_no_reserve_when_cut :
  assert property (@(posedge clk) !checking || cut_ok)
  else $error("buffer reserved while the stream drains");

  // An abort flush ends only with the begun packet sent whole and nothing left to arrive
  always @(posedge clk) begin
    cut_before <= rst_n && cut;
  end

  assign flush_end_ok = !(cut_before && !cut) ||
      (!in_packet && !tvalid && occupancy == '0 && reserved == '0);

  a_flush_end_clean :
  assert property (@(posedge clk) !checking || flush_end_ok)
  else $error("abort flush ended inside a packet or with read data still due");

  // Drain within its bound once every read has been answered
  assign settled  = DMA_BUFFER_COUNT_W'(occupancy) == reserved;
  assign drain_ok = 32'(drain_cycles) <= DRAIN_LIMIT;

  always_ff @(posedge clk) begin
    if (!rst_n || !cut || !settled) begin
      drain_cycles <= '0;
    end else if (tready && !drained && drain_cycles != '1) begin
      drain_cycles <= drain_cycles + 1'b1;
    end
  end

  a_drain_bound :
  assert property (@(posedge clk) !checking || drain_ok)
  else $error("abort drain still running after %0d ready cycles", drain_cycles);

  // Cover a packet end with a read error and an abort drain
  c_error_packet :
  cover property (@(posedge clk) checking && handshake && tlast && tuser);

  c_cut :
  cover property (@(posedge clk) checking && cut && in_packet);

endmodule
