// DMA packet stream buffer

module pmd_dma_stream
  import pmd_pkg::*;
#(
    parameter int unsigned DEPTH       = DMA_CH_BUFFER_BEATS,
    parameter pkt_type_e   PACKET_TYPE = PKT_CHANNEL
) (
    input logic                    clk,
    input logic                    rst_n,
          pmd_dma_stream_if.stream control,
          pmd_axis_if.source       out
);

  localparam int unsigned ADDRESS_W = $clog2(DEPTH);
  localparam int unsigned QUEUE_W = $clog2(DMA_PACKETS_QUEUED);

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_HEADER,
    OUT_PAYLOAD
  } out_state_e;

  typedef struct packed {
    logic [JOB_ID_W-1:0]           job_id;
    logic [GROUP_IDX_W-1:0]        group_index;
    logic [DMA_PACKET_BEATS_W-1:0] beats;
  } packet_t;

  typedef logic [ADDRESS_W:0] pointer_t;
  typedef logic [DMA_BUFFER_COUNT_W-1:0] count_t;

  if (DEPTH > DMA_RE_BUFFER_BEATS || DEPTH < AXI_BURST_MAX) begin : g_depth_check
    $error("DEPTH %0d must lie between one burst and DMA_RE_BUFFER_BEATS", DEPTH);
  end

  // Packet queue
  packet_t                             queue         [DMA_PACKETS_QUEUED];
  logic       [             QUEUE_W:0] queue_count;
  logic       [           QUEUE_W-1:0] queue_write;
  logic       [           QUEUE_W-1:0] queue_read;
  logic                                queue_pop;

  // Buffer state
  count_t                              reserved;
  pointer_t                            write_pointer;
  pointer_t                            read_pointer;
  logic                                arrived;
  logic       [             DEPTH-1:0] error_flags;
  logic       [        AXI_DATA_W-1:0] read_data;
  logic                                fetch;
  logic                                drop;

  // Packet being sent
  out_state_e                          state;
  packet_t                             packet;
  logic       [DMA_PACKET_BEATS_W-1:0] fetch_left;
  logic       [DMA_PACKET_BEATS_W-1:0] send_left;
  logic                                packet_error;
  logic                                beat_valid;
  logic                                half;
  logic                                starved;
  logic                                handshake;
  logic                                beat_done;
  logic                                packet_done;
  logic                                packet_start;
  header_t                             header;

  // Queue packets
  assign control.packet_full = queue_count == (QUEUE_W + 1)'(DMA_PACKETS_QUEUED);
  assign control.packets = DMA_PACKETS_W'(queue_count) + DMA_PACKETS_W'(state != OUT_IDLE);

  always_ff @(posedge clk) begin
    if (control.packet_valid) begin
      queue[queue_write] <= '{
          job_id: control.packet_job_id,
          group_index: control.packet_group_index,
          beats: control.packet_beats
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= '0;
      queue_write <= '0;
      queue_read  <= '0;
    end else if (control.cut) begin
      queue_count <= '0;
      queue_read  <= queue_write;
    end else begin
      queue_count <= queue_count + (QUEUE_W + 1)'(control.packet_valid) - (QUEUE_W + 1)'(queue_pop);
      if (control.packet_valid) begin
        queue_write <= queue_write + 1'b1;
      end
      if (queue_pop) begin
        queue_read <= queue_read + 1'b1;
      end
    end
  end

  // Store read data
  pmd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_buffer (
      .clk          (clk),
      .write_enable (control.write_valid),
      .write_address(write_pointer[ADDRESS_W-1:0]),
      .write_data   (control.write_data),
      .read_enable  (fetch),
      .read_address (read_pointer[ADDRESS_W-1:0]),
      .read_data    (read_data)
  );

  always_ff @(posedge clk) begin
    if (control.write_valid) begin
      error_flags[write_pointer[ADDRESS_W-1:0]] <= control.write_error;
    end
  end

  // Track reserved and arrived beats
  assign arrived = write_pointer != read_pointer;
  assign control.room = count_t'(DEPTH) - reserved;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved      <= '0;
      write_pointer <= '0;
      read_pointer  <= '0;
    end else begin
      reserved <= reserved + (control.reserve_valid ? count_t'(control.reserve_beats) : '0) -
          count_t'(fetch || drop);
      if (control.write_valid) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (fetch || drop) begin
        read_pointer <= read_pointer + 1'b1;
      end
    end
  end

  // Once cut, no further data comes when nothing is reserved
  assign starved = control.cut && reserved == '0;

  // Send header, then two stream beats per buffer beat
  assign handshake = out.tvalid && out.tready;
  assign beat_done = handshake && state == OUT_PAYLOAD && half;
  assign packet_done = beat_done && send_left == DMA_PACKET_BEATS_W'(1);
  assign packet_start = (state == OUT_IDLE || packet_done) && queue_count != '0 && !control.cut;
  assign queue_pop = packet_start;

  assign fetch = state != OUT_IDLE && fetch_left != '0 && arrived && (!beat_valid || beat_done);
  assign drop = state == OUT_IDLE && control.cut && arrived;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= OUT_IDLE;
      fetch_left   <= '0;
      send_left    <= '0;
      packet_error <= 1'b0;
      beat_valid   <= 1'b0;
      half         <= 1'b0;
    end else begin
      if (fetch) begin
        fetch_left   <= fetch_left - 1'b1;
        packet_error <= packet_error || error_flags[read_pointer[ADDRESS_W-1:0]];
        beat_valid   <= 1'b1;
      end else if (beat_done) begin
        beat_valid <= 1'b0;
      end
      if (state == OUT_HEADER && handshake) begin
        state <= OUT_PAYLOAD;
      end
      if (state == OUT_PAYLOAD && handshake) begin
        half <= !half;
      end
      if (beat_done) begin
        send_left <= send_left - 1'b1;
      end
      if (packet_done) begin
        state <= OUT_IDLE;
      end
      if (packet_start) begin
        state        <= OUT_HEADER;
        fetch_left   <= queue[queue_read].beats;
        send_left    <= queue[queue_read].beats;
        packet_error <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (packet_start) begin
      packet <= queue[queue_read];
    end
  end

  // Build the header beat
  always_comb begin
    header             = '0;
    header.job_id      = packet.job_id;
    header.group_index = packet.group_index;
    header.pkt_type    = PACKET_TYPE;
    header.beats       = 16'(2 * packet.beats);
  end

  // A cut packet is completed with zero beats in place of the data never read
  always_comb begin
    out.tvalid = 1'b0;
    out.tdata  = '0;
    out.tlast  = 1'b0;
    out.tuser  = '0;
    if (state == OUT_HEADER) begin
      out.tvalid = 1'b1;
      out.tdata  = header;
    end else if (state == OUT_PAYLOAD) begin
      out.tvalid = beat_valid || starved;
      if (beat_valid) begin
        out.tdata = half ? read_data[AXI_DATA_W-1:AXIS_W] : read_data[AXIS_W-1:0];
      end
      out.tlast = half && send_left == DMA_PACKET_BEATS_W'(1);
      out.tuser = out.tlast && packet_error;
    end
  end

  assign control.drained = control.cut && state == OUT_IDLE && reserved == '0;

endmodule
