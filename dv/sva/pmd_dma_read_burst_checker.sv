// DMA group read burst checker

module pmd_dma_read_burst_checker
  import pmd_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ch_reserve_valid,
    input logic                          re_reserve_valid,
    input logic [       DMA_BURST_W-1:0] reserve_beats,
    input logic                          ar_valid,
    input logic                          ar_ready,
    input logic [                   7:0] ar_len,
    input logic                          r_valid,
    input logic                          ch_write_valid,
    input logic                          re_write_valid,
    input logic [DMA_BUFFER_COUNT_W-1:0] ch_room,
    input logic [DMA_BUFFER_COUNT_W-1:0] re_room,
    input logic                          ch_packet_valid,
    input logic                          re_packet_valid,
    input logic                          ch_packet_full,
    input logic                          re_packet_full,
    input logic                          cut,
    input logic                          ch_drained,
    input logic                          re_drained,
    input logic                          ch_tvalid,
    input logic                          ch_tready,
    input logic                          ch_tlast,
    input logic [     DMA_PACKETS_W-1:0] ch_packets,
    input logic [   CHANNELS_HELD_W-1:0] channels_held,
    input logic                          channel_due,
    input logic                          channel_room,
    input logic                          burst_room,
    input logic                          abort_current
);

  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);

  typedef struct packed {
    logic                   to_re;
    logic [DMA_BURST_W-1:0] beats;
  } burst_t;

  logic                       reset_seen;
  logic                       checking;

  // Bursts in issue order, from buffer reservation to their last beat
  burst_t                     queue               [QUEUE_DEPTH];
  logic   [      QUEUE_W-1:0] queue_head;
  logic   [      QUEUE_W-1:0] queue_requested;
  logic   [      QUEUE_W-1:0] queue_tail;
  logic   [        QUEUE_W:0] issued_count;
  logic   [        QUEUE_W:0] requested_count;
  logic   [  DMA_BURST_W-1:0] head_beat;
  logic                       reserve;
  logic                       ar_take;
  logic                       beat_take;
  logic                       burst_end;
  burst_t                     head;
  logic   [  DMA_BURST_W-1:0] next_request_beats;

  // Abort drain as of the last cycle
  logic                       cut_before;
  logic                       settled_before;

  // Check expressions, one per property
  logic                       reserve_one_ok;
  logic                       request_ok;
  logic                       route_ok;
  logic                       issued_ok;
  logic                       requested_ok;
  logic                       room_ok;
  logic                       packet_ok;
  logic                       cut_ok;
  logic                       release_ok;
  logic                       release_progress_ok;
  logic                       packets_ok;
  logic                       channel_count_ok;

  // Channel packets queued or being sent, and channels held by ingest
  logic   [DMA_PACKETS_W-1:0] ch_queued;
  logic                       ch_sending;
  logic                       ch_start;
  logic                       ch_end;
  logic                       channels_ahead_full;
  logic                       issue_open;

  // Check only once a reset has been seen, since flops start random in simulation
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checking           = rst_n && reset_seen;
  assign reserve            = ch_reserve_valid || re_reserve_valid;
  assign ar_take            = ar_valid && ar_ready;
  assign beat_take          = r_valid && issued_count != '0;
  assign head               = queue[queue_head];
  assign next_request_beats = queue[queue_requested].beats;
  assign burst_end          = beat_take && head_beat == head.beats - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head      <= '0;
      queue_requested <= '0;
      queue_tail      <= '0;
      issued_count    <= '0;
      requested_count <= '0;
      head_beat       <= '0;
    end else begin
      if (reserve) begin
        queue[queue_tail] <= '{to_re: re_reserve_valid, beats: reserve_beats};
        queue_tail        <= queue_tail + 1'b1;
      end
      if (ar_take) begin
        queue_requested <= queue_requested + 1'b1;
      end
      if (burst_end) begin
        queue_head <= queue_head + 1'b1;
        head_beat  <= '0;
      end else if (beat_take) begin
        head_beat <= head_beat + 1'b1;
      end
      issued_count    <= issued_count + (QUEUE_W + 1)'(reserve) - (QUEUE_W + 1)'(burst_end);
      requested_count <= requested_count + (QUEUE_W + 1)'(ar_take) - (QUEUE_W + 1)'(burst_end);
    end
  end

  // Count channel packets from their first burst to their tlast. A packet leaves the
  // queue when the stream is free, and a cut empties the queue.
  assign ch_end   = ch_tvalid && ch_tready && ch_tlast;
  assign ch_start = (!ch_sending || ch_end) && ch_queued != '0 && !cut;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ch_queued  <= '0;
      ch_sending <= 1'b0;
    end else begin
      ch_queued  <= cut ? '0 : ch_queued + DMA_PACKETS_W'(ch_packet_valid) - DMA_PACKETS_W'(ch_start);
      ch_sending <= ch_start || (ch_sending && !ch_end);
    end
  end

  always_ff @(posedge clk) begin
    cut_before     <= rst_n && cut;
    settled_before <= ch_drained && re_drained && issued_count == '0;
  end

  assign reserve_one_ok = !(ch_reserve_valid && re_reserve_valid);
  assign request_ok = !ar_take ||
      queue_requested != queue_tail && 9'(ar_len) + 9'd1 == 9'(next_request_beats);
  assign route_ok = beat_take ? (head.to_re ? re_write_valid && !ch_write_valid :
      ch_write_valid && !re_write_valid) : !ch_write_valid && !re_write_valid;
  assign issued_ok = 32'(issued_count) <= DMA_READS_OUTSTANDING;
  assign requested_ok = 32'(requested_count) <= DMA_READS_OUTSTANDING &&
      requested_count <= issued_count;

  assign room_ok = reserve_beats != '0 && 32'(reserve_beats) <= AXI_BURST_MAX &&
      (!ch_reserve_valid || DMA_BUFFER_COUNT_W'(reserve_beats) <= ch_room) &&
      (!re_reserve_valid || DMA_BUFFER_COUNT_W'(reserve_beats) <= re_room) || !reserve;
  assign packet_ok = !(ch_packet_valid && (ch_packet_full || cut)) &&
      !(re_packet_valid && (re_packet_full || cut));
  assign cut_ok = !(cut && reserve);
  assign release_ok = !(cut_before && !cut) || settled_before;
  assign release_progress_ok = !(cut_before && settled_before) || !cut;

  assign packets_ok = 32'(ch_packets) == 32'(ch_queued) + 32'(ch_sending);
  assign channels_ahead_full = 32'(ch_packets) + 32'(channels_held) >= DMA_CHANNELS_AHEAD;
  assign channel_count_ok = !(ch_packet_valid && channels_ahead_full);

  // Every issue condition of a channel packet's first burst but the count and the RE room
  assign issue_open = burst_room && (!ar_valid || ar_ready) && !abort_current &&
      32'(issued_count) != DMA_READS_OUTSTANDING && !ch_packet_full;

  // One stream reserves per burst
  a_reserve_one :
  assert property (@(posedge clk) !checking || reserve_one_ok)
  else $error("both stream buffers reserved in one cycle");

  // Each address request is the oldest reserved burst, with its length
  a_request_matches :
  assert property (@(posedge clk) !checking || request_ok)
  else $error("read of %0d beats, oldest reserved burst has %0d", ar_len + 1, next_request_beats);

  // Every beat goes to the stream that reserved its burst
  a_beat_routed :
  assert property (@(posedge clk) !checking || route_ok)
  else
    $error(
        "beat of a %s burst written to ch %0d re %0d",
        head.to_re ? "RE" : "channel",
        ch_write_valid,
        re_write_valid
    );

  // At most the allowed number of group reads in flight
  a_issued_limit :
  assert property (@(posedge clk) !checking || issued_ok)
  else $error("%0d group read bursts reserved and unanswered", issued_count);

  a_requested_limit :
  assert property (@(posedge clk) !checking || requested_ok)
  else $error("%0d group read bursts in flight", requested_count);

  // A burst and a packet go only where there is room, and none while cut
  a_reserve_room :
  assert property (@(posedge clk) !checking || room_ok)
  else $error("burst of %0d beats reserved beyond the buffer's room", reserve_beats);

  a_packet_room :
  assert property (@(posedge clk) !checking || packet_ok)
  else $error("packet queued into a full queue or while cut");

  a_no_reserve_when_cut :
  assert property (@(posedge clk) !checking || cut_ok)
  else $error("burst reserved while the streams drain");

  // The drain ends only once both streams drained and every read was answered
  a_cut_release :
  assert property (@(posedge clk) !checking || release_ok)
  else $error("abort drain ended early");

  // The drain ends in the cycle after both streams drained with every read answered
  a_cut_release_progress :
  assert property (@(posedge clk) !checking || release_progress_ok)
  else $error("abort drain held after it settled");

  // The stream counts its channel packets queued or being sent
  a_channel_packets :
  assert property (@(posedge clk) !checking || packets_ok)
  else
    $error(
        "stream counts %0d channel packets, %0d queued and %0d being sent",
        ch_packets,
        ch_queued,
        ch_sending
    );

  // A channel packet starts only while fewer than DMA_CHANNELS_AHEAD channels are ahead
  a_channel_count :
  assert property (@(posedge clk) !checking || channel_count_ok)
  else
    $error(
        "channel packet started with %0d packets and %0d channels held", ch_packets, channels_held
    );

  c_reads_full :
  cover property (@(posedge clk) checking && 32'(requested_count) == DMA_READS_OUTSTANDING);

  // A channel read that only the count holds
  c_channel_count_hold :
  cover property (@(posedge clk)
      checking && channel_due && channel_room && issue_open && channels_ahead_full);

endmodule
