// DMA read side formal harness

module pmd_dma_read_props
  import pmd_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        start_valid,
    input logic                        start_ready,
    input desc_t                       start_desc,
    input logic  [         SLOT_W-1:0] start_slot,
    input logic                        start_placeholder,
    input logic                        abort_valid,
    input logic  [         SLOT_W-1:0] abort_slot,
    input logic                        ar_ready,
    input logic                        r_valid,
    input logic  [     AXI_DATA_W-1:0] r_data,
    input logic                        r_error,
    input logic                        r_last,
    input logic                        ch_tready,
    input logic                        re_tready,
    input logic  [         RE_BUF_W:0] re_room,
    input logic  [CHANNELS_HELD_W-1:0] channels_held
);

  logic first_cycle;

  pmd_job_if u_job (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_dma_ar_if u_ar (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_dma_r_if u_r (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_flush_if u_flush (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_axis_if #(
      .DATA_W(AXIS_W),
      .USER_W(1)
  ) u_ch (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_axis_if #(
      .DATA_W(AXIS_W),
      .USER_W(1)
  ) u_re (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_fault_if u_fault (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Free stimulus
  assign u_job.start_valid    = start_valid;
  assign u_job.start_ready    = start_ready;
  assign u_job.desc           = start_desc;
  assign u_job.slot           = start_slot;
  assign u_job.placeholder    = start_placeholder;
  assign u_job.start_withdraw = 1'b0;
  assign u_job.pending_valid  = '0;
  assign u_job.abort_valid    = abort_valid;
  assign u_job.abort_slot     = abort_slot;
  assign u_job.done_valid     = 1'b0;
  assign u_job.done_slot      = '0;
  assign u_job.done_cut       = 1'b0;
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_pending_id
    assign u_job.pending_id[slot] = '0;
  end

  assign u_ar.ready = ar_ready;
  assign u_r.valid = r_valid;
  assign u_r.data = r_data;
  assign u_r.error = r_error;
  assign u_r.last = r_last;
  assign u_ch.tready = ch_tready;
  assign u_re.tready = re_tready;
  assign u_flush.re_room = re_room;
  assign u_flush.channels_held = channels_held;

  pmd_dma_read u_read (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (u_job.monitor),
      .ar   (u_ar.requester),
      .r    (u_r.sink),
      .ch   (u_ch.source),
      .re   (u_re.source),
      .flush(u_flush.dma),
      .fault(u_fault.source)
  );

  // Start in reset, and let reset come again at any cycle
  initial first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  r_reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  // Start only descriptors that passed the checks, one job at a time. Ingest
  // takes the next job once the previous one's input has ended, which is after
  // its last burst was issued or after its abort.
  logic start_take;
  logic desc_legal;

  assign start_take = start_valid && start_ready && !start_placeholder;
  assign desc_legal = start_desc.layers >= 4'd1 && start_desc.layers <= 4'(NR_CPE) &&
      start_desc.group_rbs >= 3'(MIN_RBS_CPE) && start_desc.group_rbs <= 3'(MAX_RBS) &&
      start_desc.group_count != '0 && start_desc.channel_addr[3:0] == '0 &&
      start_desc.re_addr[3:0] == '0;

  r_start_legal :
  assume property (@(posedge clk) !start_take ||
                   desc_legal && !u_read.pending_valid && u_read.plan_state == 2'd0);

  // Answer only requested bursts, in order, with their lengths
  r_r_legal :
  assume property (@(posedge clk) !r_valid || rst_n && u_read.u_dma_read_burst_checker.requested_count != '0);

  // Tie the checker's burst queue to the read engine's bursts in flight.
  // These lemmas make the checker's properties inductive and are proved with them.
  localparam int unsigned INFLIGHT_W = $clog2(DMA_READS_OUTSTANDING);
  localparam int unsigned QUEUE_W = $clog2(16);

  logic count_ok;
  logic queue_ok;
  logic plan_ok;

  always_comb begin
    logic [INFLIGHT_W-1:0] slot;
    logic [QUEUE_W-1:0] position;
    count_ok = u_read.u_dma_read_burst_checker.reset_seen;
    count_ok &= 32'(u_read.inflight_count) <= DMA_READS_OUTSTANDING;
    count_ok &= 32'(u_read.inflight_count) == 32'(u_read.u_dma_read_burst_checker.issued_count);
    count_ok &= 32'(u_read.u_dma_read_burst_checker.issued_count) ==
        32'(u_read.u_dma_read_burst_checker.requested_count) + 32'(u_ar.valid);
    count_ok &= QUEUE_W'(u_read.u_dma_read_burst_checker.queue_head + QUEUE_W'(u_read.u_dma_read_burst_checker.issued_count)) ==
        u_read.u_dma_read_burst_checker.queue_tail;
    count_ok &= QUEUE_W'(u_read.u_dma_read_burst_checker.queue_requested + QUEUE_W'(u_ar.valid)) ==
        u_read.u_dma_read_burst_checker.queue_tail;
    count_ok &= INFLIGHT_W'(u_read.inflight_read + INFLIGHT_W'(u_read.inflight_count)) ==
        u_read.inflight_write;
    count_ok &= u_read.head_beat == u_read.u_dma_read_burst_checker.head_beat;
    count_ok &= u_read.inflight_count == '0 || u_read.head_beat < u_read.u_dma_read_burst_checker.head.beats;
    count_ok &= u_read.inflight_count != '0 || u_read.head_beat == '0;
    count_ok &= !u_ar.valid ||
        9'(u_ar.len) + 9'd1 == 9'(u_read.u_dma_read_burst_checker.queue[u_read.u_dma_read_burst_checker.queue_requested].beats);
    queue_ok = 1'b1;
    for (int k = 0; k < DMA_READS_OUTSTANDING; k++) begin
      slot = INFLIGHT_W'(u_read.inflight_read + INFLIGHT_W'(k));
      position = QUEUE_W'(u_read.u_dma_read_burst_checker.queue_head + QUEUE_W'(k));
      if (k < 32'(u_read.inflight_count)) begin
        queue_ok &= u_read.inflight[slot].to_re == u_read.u_dma_read_burst_checker.queue[position].to_re;
        queue_ok &= u_read.inflight[slot].beats == u_read.u_dma_read_burst_checker.queue[position].beats;
        queue_ok &= u_read.u_dma_read_burst_checker.queue[position].beats != '0 &&
            32'(u_read.u_dma_read_burst_checker.queue[position].beats) <= AXI_BURST_MAX;
      end
    end
    plan_ok = u_read.plan_state != 2'd3;
    plan_ok &= !u_read.cut || u_read.plan_state == 2'd0 && !u_read.current_valid;
    if (u_read.pending_valid) begin
      plan_ok &= u_read.pending.ch_beats != '0 && u_read.pending.re_beats != '0;
      plan_ok &= u_read.pending_ch_addr[3:0] == '0 && u_read.pending_re_addr[3:0] == '0;
    end
    if (u_read.plan_state != 2'd0) begin
      plan_ok &= u_read.current.ch_beats != '0 && u_read.current.re_beats != '0;
      plan_ok &= u_read.packet_left != '0;
      plan_ok &= u_read.ch_addr[3:0] == '0 && u_read.re_addr[3:0] == '0;
    end
    if (u_read.plan_state == 2'd2) begin
      plan_ok &= u_read.burst_beats != '0 && 32'(u_read.burst_beats) <= AXI_BURST_MAX &&
          DMA_PACKET_BEATS_W'(u_read.burst_beats) <= u_read.packet_left;
      plan_ok &= 32'(u_read.burst_beats) <= 32'(u_read.page_left);
    end
  end

  a_lemma_count :
  assert property (@(posedge clk) !rst_n || count_ok);

  a_lemma_queue :
  assert property (@(posedge clk) !rst_n || queue_ok);

  a_lemma_plan :
  assert property (@(posedge clk) !rst_n || plan_ok);

  // Tie the checker's channel packet count to the channel stream's queue and output
  logic packets_ok;

  assign packets_ok = 32'(u_read.u_ch_stream.queue_count) <= DMA_PACKETS_QUEUED &&
      u_read.u_dma_read_burst_checker.ch_queued == DMA_PACKETS_W'(u_read.u_ch_stream.queue_count) &&
      u_read.u_dma_read_burst_checker.ch_sending == (u_read.u_ch_stream.state != 2'd0);

  a_lemma_packets :
  assert property (@(posedge clk) !rst_n || packets_ok);

  c_abort_in_packet :
  cover property (@(posedge clk) rst_n && u_read.cut && u_read.u_re_stream.state == 2'd2);

  // Reach a reset with reads in flight and a read after it
  logic reset_in_flight;

  initial reset_in_flight = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n && !first_cycle && u_read.inflight_count != '0) reset_in_flight <= 1'b1;
  end

  c_read_after_reset :
  cover property (@(posedge clk) rst_n && reset_in_flight && u_ar.valid && ar_ready);

endmodule
