// DMA packet stream formal harness

module pmd_dma_stream_props
  import pmd_pkg::*;
#(
    parameter int unsigned DEPTH = AXI_BURST_MAX,
    parameter int unsigned PACKET_BEATS_MAX = 3
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          packet_valid,
    input logic [          JOB_ID_W-1:0] packet_job_id,
    input logic [       GROUP_IDX_W-1:0] packet_group_index,
    input logic [DMA_PACKET_BEATS_W-1:0] packet_beats,
    input logic                          reserve_valid,
    input logic [       DMA_BURST_W-1:0] reserve_beats,
    input logic                          write_valid,
    input logic [        AXI_DATA_W-1:0] write_data,
    input logic                          write_error,
    input logic                          cut,
    input logic                          tready
);

  localparam int unsigned OWED_W = 8;

  logic first_cycle;

  pmd_dma_stream_if u_control (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_axis_if #(
      .DATA_W(AXIS_W),
      .USER_W(1)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Free stimulus
  assign u_control.packet_valid       = packet_valid;
  assign u_control.packet_job_id      = packet_job_id;
  assign u_control.packet_group_index = packet_group_index;
  assign u_control.packet_beats       = packet_beats;
  assign u_control.reserve_valid      = reserve_valid;
  assign u_control.reserve_beats      = reserve_beats;
  assign u_control.write_valid        = write_valid;
  assign u_control.write_data         = write_data;
  assign u_control.write_error        = write_error;
  assign u_control.cut                = cut;
  assign u_out.tready                 = tready;

  pmd_dma_stream #(
      .DEPTH      (DEPTH),
      .PACKET_TYPE(PKT_RE)
  ) u_stream (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(u_control.stream),
      .out    (u_out.source)
  );

  // Start in reset, and let reset come again at any cycle
  initial first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  r_reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  // Follow the beats reserved and not yet written
  logic [OWED_W-1:0] owed;
  logic              cut_before;
  logic              drained_before;
  logic              settled_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      owed <= owed + (reserve_valid ? OWED_W'(reserve_beats) : '0) - OWED_W'(write_valid);
    end
    cut_before     <= rst_n && cut;
    drained_before <= u_control.drained;
    settled_before <= owed == '0;
  end

  // Drive the stream as the read engine does: a packet only when the queue has
  // room, a burst only when the buffer has room for it, data only for reserved
  // beats, nothing new while cut, and cut held until the stream has drained and
  // every read was answered.
  r_packet_legal :
  assume property (@(posedge clk) !packet_valid ||
                   !u_control.packet_full && !cut && packet_beats != '0 &&
                   32'(packet_beats) <= PACKET_BEATS_MAX);

  r_reserve_legal :
  assume property (@(posedge clk) !reserve_valid ||
                   !cut && reserve_beats != '0 && 32'(reserve_beats) <= AXI_BURST_MAX &&
                   DMA_BUFFER_COUNT_W'(reserve_beats) <= u_control.room);

  r_write_legal :
  assume property (@(posedge clk) !write_valid || rst_n && owed != '0);

  r_cut_legal :
  assume property (@(posedge clk) !(cut_before && !cut) || drained_before && settled_before);

  // Tie the checker's framing and the buffer counts to the stream's state.
  // These lemmas make the checker's properties inductive and are proved with them.
  localparam int unsigned QUEUE_W = $clog2(DMA_PACKETS_QUEUED);
  localparam int unsigned POINTER_W = $clog2(DEPTH) + 1;

  logic queue_ok;
  logic count_ok;
  logic lemma_ok;

  always_comb begin
    logic [QUEUE_W-1:0] position;
    logic [15:0] sent_beats;
    sent_beats = 16'(2 * u_stream.send_left) - 16'(u_stream.half);
    queue_ok   = 32'(u_stream.queue_count) <= DMA_PACKETS_QUEUED;
    queue_ok &= QUEUE_W'(u_stream.queue_read + QUEUE_W'(u_stream.queue_count)) ==
        u_stream.queue_write;
    count_ok = 32'(u_stream.reserved) ==
        32'(owed) + 32'(POINTER_W'(u_stream.write_pointer - u_stream.read_pointer));
    lemma_ok = 1'b1;
    if (u_stream.state != 2'd0) begin
      lemma_ok &= u_stream.starved ||
          u_stream.fetch_left + DMA_PACKET_BEATS_W'(u_stream.beat_valid) == u_stream.send_left;
      lemma_ok &= u_stream.packet.beats != '0 && 32'(u_stream.packet.beats) <= PACKET_BEATS_MAX;
    end
    for (int k = 0; k < DMA_PACKETS_QUEUED; k++) begin
      position = QUEUE_W'(u_stream.queue_read + QUEUE_W'(k));
      if (k < 32'(u_stream.queue_count)) begin
        queue_ok &= u_stream.queue[position].beats != '0 &&
            32'(u_stream.queue[position].beats) <= PACKET_BEATS_MAX;
      end
    end
    case (u_stream.state)
      2'd0: begin
        lemma_ok &= !u_stream.u_dma_read_checker.in_packet && !u_stream.half &&
            !u_stream.beat_valid;
      end
      2'd1: begin
        lemma_ok &= !u_stream.u_dma_read_checker.in_packet && !u_stream.half &&
            u_stream.send_left == u_stream.packet.beats;
      end
      2'd2: begin
        lemma_ok &= u_stream.u_dma_read_checker.in_packet && u_stream.send_left != '0 &&
            u_stream.send_left <= u_stream.packet.beats &&
            u_stream.u_dma_read_checker.beats_left == sent_beats;
      end
      default: lemma_ok = 1'b0;
    endcase
  end

  // Bound the ready cycles the drain still needs by its header, payload and
  // buffered beats, each of which takes one
  logic drain_ok;

  always_comb begin
    logic [10:0] needed;
    needed = 11'(u_stream.reserved);
    if (u_stream.state == 2'd1) begin
      needed += 11'd1 + 11'(2 * u_stream.send_left);
    end else if (u_stream.state == 2'd2) begin
      needed += 11'(2 * u_stream.send_left) - 11'(u_stream.half);
    end
    drain_ok = !(cut && owed == '0) ||
        32'(u_stream.u_dma_read_checker.drain_cycles) + 32'(needed) <=
        u_stream.u_dma_read_checker.DRAIN_LIMIT;
  end

  a_lemma_drain :
  assert property (@(posedge clk) !rst_n || drain_ok);

  a_checker_armed :
  assert property (@(posedge clk) !rst_n || u_stream.u_dma_read_checker.reset_seen);

  a_lemma_queue :
  assert property (@(posedge clk) !rst_n || queue_ok);

  a_lemma_count :
  assert property (@(posedge clk) !rst_n || count_ok);

  a_lemma_frame :
  assert property (@(posedge clk) !rst_n || lemma_ok);

  c_cut_packet_done :
  cover property (@(posedge clk) rst_n && cut && u_out.tvalid && tready && u_out.tlast);

  c_two_packets :
  cover property (@(posedge clk) rst_n && u_stream.packet_done && u_stream.queue_count != '0);

  // Reach a reset inside a packet and a packet after it
  logic reset_in_packet;

  initial reset_in_packet = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n && !first_cycle && u_stream.state != 2'd0) reset_in_packet <= 1'b1;
  end

  c_packet_after_reset :
  cover property (@(posedge clk) rst_n && reset_in_packet && u_out.tvalid && tready && u_out.tlast);

endmodule
