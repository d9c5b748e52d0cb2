// DMA group reads and input packets

module pmd_dma_read
  import pmd_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          pmd_job_if.monitor      job,
          pmd_flush_if.dma        flush,
          pmd_dma_ar_if.requester ar,
          pmd_dma_r_if.sink       r,
          pmd_axis_if.source      ch,
          pmd_axis_if.source      re,
          pmd_fault_if.source     fault
);

  localparam int unsigned INFLIGHT_W = $clog2(DMA_READS_OUTSTANDING);
  localparam int unsigned BEAT_SHIFT = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned PAGE_BEATS = AXI_BOUNDARY_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS);
  localparam int unsigned RE_BEATS = DMA_RE_BEATS_PER_RB / RE_PER_RB;

  // RE slots kept spare for beats that neither count holds: the stream's output beat, the
  // beats in ingest's input buffer, a part-written RE and the cycle-old room
  localparam int unsigned ROOM_SPARE_RES = 3;

  typedef enum logic [1:0] {
    PLAN_IDLE,
    PLAN_SIZE,
    PLAN_ISSUE
  } plan_state_e;

  typedef logic [DMA_PACKET_BEATS_W-1:0] beats_t;

  typedef struct packed {
    logic [JOB_ID_W-1:0]      job_id;
    logic [SLOT_W-1:0]        slot;
    beats_t                   ch_beats;
    beats_t                   re_beats;
    logic [GROUP_COUNT_W-1:0] group_count;
  } job_t;

  // Burst in flight, answered in issue order on ID 0
  typedef struct packed {
    logic                   to_re;
    logic [DMA_BURST_W-1:0] beats;
    logic [JOB_ID_W-1:0]    job_id;
    logic [GROUP_IDX_W-1:0] group_index;
    logic                   group_first;
  } burst_t;

  pmd_dma_stream_if ch_control (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_dma_stream_if re_control (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Jobs
  logic                          start_take;
  logic                          abort_current;
  logic                          abort_pending;
  logic                          pending_valid;
  job_t                          pending;
  logic        [ AXI_ADDR_W-1:0] pending_ch_addr;
  logic        [ AXI_ADDR_W-1:0] pending_re_addr;
  logic                          current_valid;
  job_t                          current;
  logic                          cut;

  // Planner
  plan_state_e                   plan_state;
  logic                          plan_load;
  logic                          to_re;
  logic                          packet_first;
  logic                          group_first;
  beats_t                        packet_left;
  logic        [GROUP_IDX_W-1:0] group_index;
  logic        [ AXI_ADDR_W-1:0] ch_addr;
  logic        [ AXI_ADDR_W-1:0] re_addr;
  logic        [ AXI_ADDR_W-1:0] burst_addr;
  logic        [       PAGE_W:0] page_left;
  logic        [DMA_BURST_W-1:0] burst_beats;
  logic        [DMA_BURST_W-1:0] size_beats;
  logic                          room_ok;
  logic                          channel_room;
  logic                          channel_turn;
  logic                          channel_paced;
  logic                          issue;
  logic                          packet_end;
  logic                          job_end;

  // Bursts in flight
  burst_t                        inflight          [DMA_READS_OUTSTANDING];
  logic        [   INFLIGHT_W:0] inflight_count;
  logic        [ INFLIGHT_W-1:0] inflight_write;
  logic        [ INFLIGHT_W-1:0] inflight_read;
  burst_t                        head;
  logic        [DMA_BURST_W-1:0] head_beat;
  logic                          beat_take;
  logic                          burst_end;
  logic                          group_error_seen;
  logic                          group_error_clear;

  // Take job starts and aborts
  assign start_take = job.start_valid && job.start_ready && !job.placeholder;
  assign abort_current = job.abort_valid && current_valid && job.abort_slot == current.slot;
  assign abort_pending = job.abort_valid && pending_valid && job.abort_slot == pending.slot;
  assign plan_load = plan_state == PLAN_IDLE && pending_valid && !cut && !job.abort_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
    end else if (start_take) begin
      pending_valid <= 1'b1;
    end else if (plan_load || abort_pending) begin
      pending_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start_take) begin
      pending.job_id      <= job.desc.job_id;
      pending.slot        <= job.slot;
      pending.ch_beats    <= beats_t'(job.desc.layers) * beats_t'(DMA_CH_BEATS_PER_LAYER);
      pending.re_beats    <= beats_t'(job.desc.group_rbs) * beats_t'(DMA_RE_BEATS_PER_RB);
      pending.group_count <= job.desc.group_count;
      pending_ch_addr     <= job.desc.channel_addr;
      pending_re_addr     <= job.desc.re_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_load) begin
      current <= pending;
    end
  end

  // An abort stops the reads and drains both streams before the next job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_valid <= 1'b0;
      cut           <= 1'b0;
    end else begin
      if (plan_load) begin
        current_valid <= 1'b1;
      end else if (abort_current) begin
        current_valid <= 1'b0;
      end
      if (abort_current) begin
        cut <= 1'b1;
      end else if (ch_control.drained && re_control.drained && inflight_count == '0) begin
        cut <= 1'b0;
      end
    end
  end

  assign ch_control.cut = cut;
  assign re_control.cut = cut;

  // Ingest drops every beat and starts no job until the drain is over
  assign flush.busy = cut;

  // Size the next burst: at most 16 beats, within the packet and the 4 KB page
  assign burst_addr = to_re ? re_addr : ch_addr;
  assign page_left = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(burst_addr[BEAT_SHIFT+:PAGE_W]);

  always_comb begin
    size_beats = DMA_BURST_W'(AXI_BURST_MAX);
    if (packet_left < beats_t'(size_beats)) begin
      size_beats = DMA_BURST_W'(packet_left);
    end
    if (page_left < (PAGE_W + 1)'(size_beats)) begin
      size_beats = DMA_BURST_W'(page_left);
    end
  end

  // Issue once the stream buffer has room for the whole burst
  assign room_ok = (to_re ? re_control.room : ch_control.room) >= DMA_BUFFER_COUNT_W'(burst_beats);

  // Read a channel only once the RE buffer can take every RE beat held here and the whole
  // RE packet of its group, and only while fewer than DMA_CHANNELS_AHEAD channels are on
  // their way to the QRD. A channel then waits at most about two QRD intervals before the
  // QRD takes it, which keeps a rank-deficient channel within the capture bound. The count
  // takes a channel twice while its packet is sent into an open group, which only delays
  // the next read.
  assign channel_room = 32'(flush.re_room) * RE_BEATS + 32'(re_control.room) >=
      DMA_RE_BUFFER_BEATS + 32'(current.re_beats) + ROOM_SPARE_RES * RE_BEATS;
  assign channel_turn = !packet_first ||
      32'(ch_control.packets) + 32'(flush.channels_held) < DMA_CHANNELS_AHEAD;
  assign channel_paced = to_re || (channel_room && channel_turn);

  assign issue = plan_state == PLAN_ISSUE && room_ok && channel_paced && (!ar.valid || ar.ready) &&
      !abort_current &&
      inflight_count != (INFLIGHT_W + 1)'(DMA_READS_OUTSTANDING) &&
      !(packet_first && (to_re ? re_control.packet_full : ch_control.packet_full));
  assign packet_end = packet_left == beats_t'(burst_beats);
  assign job_end = packet_end && to_re && group_index == current.group_count - 1'b1;

  // Walk the groups of the job, channel packet then RE packet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_state <= PLAN_IDLE;
    end else if (abort_current) begin
      plan_state <= PLAN_IDLE;
    end else begin
      case (plan_state)
        PLAN_IDLE: begin
          if (plan_load) begin
            plan_state <= PLAN_SIZE;
          end
        end
        PLAN_SIZE: plan_state <= PLAN_ISSUE;
        default: begin
          if (issue) begin
            plan_state <= job_end ? PLAN_IDLE : PLAN_SIZE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (plan_load) begin
      to_re        <= 1'b0;
      packet_first <= 1'b1;
      group_first  <= 1'b1;
      packet_left  <= pending.ch_beats;
      group_index  <= '0;
      ch_addr      <= pending_ch_addr;
      re_addr      <= pending_re_addr;
    end else if (plan_state == PLAN_SIZE) begin
      burst_beats <= size_beats;
    end else if (issue) begin
      packet_first <= packet_end;
      group_first  <= 1'b0;
      packet_left  <= packet_left - beats_t'(burst_beats);
      if (to_re) begin
        re_addr <= re_addr + (AXI_ADDR_W'(burst_beats) << BEAT_SHIFT);
      end else begin
        ch_addr <= ch_addr + (AXI_ADDR_W'(burst_beats) << BEAT_SHIFT);
      end
      if (packet_end) begin
        to_re       <= !to_re;
        packet_left <= to_re ? current.ch_beats : current.re_beats;
        if (to_re) begin
          group_index <= group_index + 1'b1;
          group_first <= 1'b1;
        end
      end
    end
  end

  // Read request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar.valid <= 1'b0;
    end else if (issue) begin
      ar.valid <= 1'b1;
    end else if (ar.ready) begin
      ar.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ar.addr <= burst_addr;
      ar.len  <= 8'(burst_beats - 1'b1);
    end
  end

  // Reserve buffer space and queue the packet with its first burst
  assign ch_control.reserve_valid = issue && !to_re;
  assign re_control.reserve_valid = issue && to_re;
  assign ch_control.reserve_beats = burst_beats;
  assign re_control.reserve_beats = burst_beats;

  assign ch_control.packet_valid = issue && !to_re && packet_first;
  assign re_control.packet_valid = issue && to_re && packet_first;
  assign ch_control.packet_job_id = current.job_id;
  assign re_control.packet_job_id = current.job_id;
  assign ch_control.packet_group_index = group_index;
  assign re_control.packet_group_index = group_index;
  assign ch_control.packet_beats = current.ch_beats;
  assign re_control.packet_beats = current.re_beats;

  // Record bursts in flight
  always_ff @(posedge clk) begin
    if (issue) begin
      inflight[inflight_write] <= '{
          to_re: to_re,
          beats: burst_beats,
          job_id: current.job_id,
          group_index: group_index,
          group_first: group_first
      };
    end
  end

  assign head = inflight[inflight_read];

  // A response with nothing in flight is left over from before reset
  assign beat_take = r.valid && inflight_count != '0;
  assign burst_end = beat_take && head_beat == head.beats - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_count <= '0;
      inflight_write <= '0;
      inflight_read  <= '0;
      head_beat      <= '0;
    end else begin
      inflight_count <= inflight_count + (INFLIGHT_W + 1)'(issue) - (INFLIGHT_W + 1)'(burst_end);
      if (issue) begin
        inflight_write <= inflight_write + 1'b1;
      end
      if (burst_end) begin
        inflight_read <= inflight_read + 1'b1;
        head_beat     <= '0;
      end else if (beat_take) begin
        head_beat <= head_beat + 1'b1;
      end
    end
  end

  // Steer read data, zeroing a failed beat
  assign ch_control.write_valid = beat_take && !head.to_re;
  assign re_control.write_valid = beat_take && head.to_re;
  assign ch_control.write_data = r.error ? '0 : r.data;
  assign re_control.write_data = r.error ? '0 : r.data;
  assign ch_control.write_error = r.error;
  assign re_control.write_error = r.error;

  // Raise BUS_ERROR at the first failed beat of each group
  assign group_error_clear = beat_take && head_beat == '0 && head.group_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_error_seen <= 1'b0;
      fault.valid      <= 1'b0;
    end else begin
      if (beat_take) begin
        group_error_seen <= (group_error_seen && !group_error_clear) || r.error;
      end
      fault.valid <= beat_take && r.error && (!group_error_seen || group_error_clear);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      fault.job_id      <= head.job_id;
      fault.group_index <= head.group_index;
    end
  end

  assign fault.code = FAULT_BUS_ERROR;

  // Packet streams
  pmd_dma_stream #(
      .DEPTH      (DMA_CH_BUFFER_BEATS),
      .PACKET_TYPE(PKT_CHANNEL)
  ) u_ch_stream (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(ch_control),
      .out    (ch)
  );

  pmd_dma_stream #(
      .DEPTH      (DMA_RE_BUFFER_BEATS),
      .PACKET_TYPE(PKT_RE)
  ) u_re_stream (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(re_control),
      .out    (re)
  );

  // Other job fields are the job queue's and ingest's. RLAST is unused, as beats are counted.
  logic unused_job;
  assign unused_job = ^{job.start_withdraw, job.pending_valid, job.done_valid, job.done_slot,
      job.done_cut, r.last};

  // Only channel packets are paced by count
  logic unused_re_packets;
  assign unused_re_packets = ^re_control.packets;

endmodule
