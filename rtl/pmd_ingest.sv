// Packet ingest and group matching

module pmd_ingest #(
    parameter int unsigned NR = 4,
    parameter int unsigned NT_MAX = 4,
    parameter int unsigned Y_W = 21,
    parameter bit DMA = 1'b0,
    // Group sizes are checked by the job queue, so ingest has no use for the minimum
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned MIN_RBS = 1
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    pmd_axis_if.sink       ch,
    pmd_axis_if.sink       re,
    pmd_job_if.ingest      job,
    pmd_flush_if.ingest    flush,
    pmd_qrd_in_if.source   qrd,
    pmd_grp_info_if.source info,
    pmd_release_if.sink    release_bus,
    pmd_fault_if.source    fault,
    pmd_rebuf_if.ingest    rebuf
);

  import pmd_pkg::*;

  localparam int unsigned LANES = NR / 2;
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned LANE_SHIFT = $clog2(LANES);
  localparam int unsigned CH_BEATS = NR * NT_MAX / 2;
  localparam int unsigned CH_BEAT_W = $clog2(CH_BEATS);
  localparam int unsigned BEAT_W = $clog2(MAX_GROUP_RES * LANES + 1);
  localparam int unsigned FAULT_SOURCES = 7;

  typedef enum logic [1:0] {
    STREAM_HEAD,
    STREAM_PAYLOAD,
    STREAM_DROP
  } stream_state_e;

  typedef enum logic [1:0] {
    CLASS_STRAY,
    CLASS_MATCH,
    CLASS_AHEAD
  } class_e;

  // Stream heads
  logic                            ch_head_valid;
  logic          [     AXIS_W-1:0] ch_head_data;
  logic                            ch_head_last;
  logic                            ch_head_user;
  logic                            ch_pop;
  logic                            re_head_valid;
  logic          [     AXIS_W-1:0] re_head_data;
  logic                            re_head_last;
  logic                            re_head_user;
  logic                            re_pop;
  header_t                         ch_header;
  header_t                         re_header;
  class_e                          ch_class;
  class_e                          re_class;

  // Current job
  logic                            job_active;
  desc_t                           job_desc;
  logic          [     SLOT_W-1:0] job_slot;
  logic          [GROUP_IDX_W-1:0] expected_group;
  logic                            job_last_group;
  logic                            start_fire;
  logic                            abort_hit;
  logic                            abort_cut;
  logic                            ending;
  logic                            end_done;
  logic                            flushing;

  // Current group
  logic                            group_open;
  logic                            group_malformed;
  logic                            group_bus_error;
  logic                            group_zero;
  stream_state_e                   ch_state;
  stream_state_e                   re_state;
  logic          [     BEAT_W-1:0] ch_beat;
  logic          [     BEAT_W-1:0] re_beat;
  logic          [     BEAT_W-1:0] ch_expected;
  logic          [     BEAT_W-1:0] re_expected;
  logic          [       IQ_W-1:0] magnitude;
  logic          [       IQ_W-2:0] y_magnitude;
  logic          [     NT_MAX-1:0] nonzero;
  logic          [   IN_SAT_W-1:0] sat_count;
  logic          [   IN_SAT_W-1:0] sat_next;
  logic          [     NT_MAX-1:0] zero_layer;

  // Decisions of this cycle
  logic                            expecting;
  logic                            ch_stray_drop;
  logic                            re_stray_drop;
  logic                            decide;
  logic                            ahead;
  logic                            header_length_bad;
  logic                            ch_payload_take;
  logic                            re_payload_take;
  logic                            ch_drop_take;
  logic                            re_drop_take;
  logic                            ch_final;
  logic                            re_final;
  logic                            malformed_now;
  logic                            close;
  logic                            record_valid;
  logic                            record_ready;

  // RE buffer
  logic          [     RE_BUF_W:0] write_pointer;
  logic          [     RE_BUF_W:0] commit_pointer;
  logic          [     RE_BUF_W:0] occupancy;
  logic          [     LANE_W-1:0] re_lane;
  logic                            re_space;

  // Faults and channel bank
  fault_event_t                    fault_push        [FAULT_SOURCES];
  logic                            fault_room;
  logic                            bank_busy;

  // Absolute value of a sample component, 32768 for -32768
  function automatic logic [IQ_W-1:0] magnitude_of(logic [IQ_W-1:0] value);
    return value[IQ_W-1] ? IQ_W'(-value) : value;
  endfunction

  // OR of the beat's components, each inverted when negative
  // A component v overflows the RE issue's shift s when v or ~v reaches 2^(Y_W - 1 - s),
  // so the OR over a group's REs tells whether any of its samples overflows.
  function automatic logic [IQ_W-2:0] overflow_magnitude(logic [AXIS_W-1:0] beat);
    logic [IQ_W-2:0] result;
    result = '0;
    for (int c = 0; c < AXIS_W / IQ_W; c++) begin
      result |= beat[IQ_W*c+IQ_W-1] ? ~beat[IQ_W*c+:IQ_W-1] : beat[IQ_W*c+:IQ_W-1];
    end
    return result;
  endfunction

  // Components of a beat at -32768 or 32767
  function automatic logic [2:0] full_scale_count(logic [AXIS_W-1:0] beat);
    logic [2:0] count;
    count = '0;
    for (int c = 0; c < 4; c++) begin
      if (beat[16*c+:16] == 16'h8000 || beat[16*c+:16] == 16'h7fff) begin
        count = count + 3'd1;
      end
    end
    return count;
  endfunction

  pmd_ingest_skid #(
      .KEEP_USER(DMA)
  ) u_ch_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .stream    (ch),
      .head_valid(ch_head_valid),
      .head_data (ch_head_data),
      .head_last (ch_head_last),
      .head_user (ch_head_user),
      .pop       (ch_pop)
  );

  pmd_ingest_skid #(
      .KEEP_USER(DMA)
  ) u_re_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .stream    (re),
      .head_valid(re_head_valid),
      .head_data (re_head_data),
      .head_last (re_head_last),
      .head_user (re_head_user),
      .pop       (re_pop)
  );

  assign ch_header = header_t'(ch_head_data);
  assign re_header = header_t'(re_head_data);

  // Classify each stream's head header against the expected group
  always_comb begin
    logic ch_queued;
    logic re_queued;
    ch_queued = 1'b0;
    re_queued = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      ch_queued |= job.pending_valid[s] && (job.pending_id[s] == ch_header.job_id);
      re_queued |= job.pending_valid[s] && (job.pending_id[s] == re_header.job_id);
    end

    ch_class = CLASS_STRAY;
    if (ch_header.pkt_type == PKT_CHANNEL) begin
      if (ch_header.job_id == job_desc.job_id) begin
        if (ch_header.group_index == expected_group) begin
          ch_class = CLASS_MATCH;
        end else if (ch_header.group_index > expected_group) begin
          ch_class = CLASS_AHEAD;
        end
      end else if (ch_queued) begin
        ch_class = CLASS_AHEAD;
      end
    end

    re_class = CLASS_STRAY;
    if (re_header.pkt_type == PKT_RE) begin
      if (re_header.job_id == job_desc.job_id) begin
        if (re_header.group_index == expected_group) begin
          re_class = CLASS_MATCH;
        end else if (re_header.group_index > expected_group) begin
          re_class = CLASS_AHEAD;
        end
      end else if (re_queued) begin
        re_class = CLASS_AHEAD;
      end
    end
  end

  // Expected payload lengths
  assign ch_expected = BEAT_W'(32'(job_desc.layers) * LANES);
  assign re_expected = BEAT_W'(32'(job_desc.group_rbs) * RE_PER_RB * LANES);
  assign ch_final = ch_beat == ch_expected - 1'b1;
  assign re_final = re_beat == re_expected - 1'b1;
  assign job_last_group = expected_group == GROUP_IDX_W'(job_desc.group_count - 1'b1);

  // RE slot free at the write pointer
  assign occupancy = write_pointer - rebuf.read_pointer;
  assign re_space = occupancy < (RE_BUF_W + 1)'(RE_BUF_DEPTH);

  // Drop stray packets and decide the expected group
  always_comb begin
    expecting = job_active && !group_open && !ending && !abort_hit;

    ch_stray_drop = expecting && (ch_state == STREAM_HEAD) && ch_head_valid &&
        (ch_class == CLASS_STRAY) && fault_room;
    re_stray_drop = expecting && (re_state == STREAM_HEAD) && re_head_valid &&
        (re_class == CLASS_STRAY) && fault_room;

    decide = expecting && (ch_state == STREAM_HEAD) && (re_state == STREAM_HEAD) &&
        ch_head_valid && re_head_valid && (ch_class != CLASS_STRAY) &&
        (re_class != CLASS_STRAY) && fault_room;
    ahead = decide && ((ch_class == CLASS_AHEAD) || (re_class == CLASS_AHEAD));
    header_length_bad = decide && !ahead &&
        ((ch_header.beats != 16'(ch_expected)) || ch_head_last ||
         (re_header.beats != 16'(re_expected)) || re_head_last);
  end

  // Read payloads, keeping the channel bank until the normalizer has taken it
  always_comb begin
    ch_payload_take = (ch_state == STREAM_PAYLOAD) && ch_head_valid && !bank_busy && fault_room &&
        !abort_cut;
    re_payload_take = (re_state == STREAM_PAYLOAD) && re_head_valid && re_space && fault_room &&
        !abort_cut;
    ch_drop_take = (ch_state == STREAM_DROP) && ch_head_valid;
    re_drop_take = (re_state == STREAM_DROP) && re_head_valid;
    malformed_now = header_length_bad ||
        (ch_payload_take && (ch_head_last != ch_final)) ||
        (re_payload_take && (re_head_last != re_final));

    ch_pop = ch_stray_drop || (decide && (ch_class == CLASS_MATCH)) || ch_payload_take ||
        ch_drop_take || flushing;
    re_pop = re_stray_drop || (decide && (re_class == CLASS_MATCH)) || re_payload_take ||
        re_drop_take || flushing;
  end

  // A read error zeroes the group's output as a malformed packet does
  assign group_zero = group_malformed || group_bus_error;

  // Close a group once neither stream is in its payload
  assign record_valid = group_open && (ch_state != STREAM_PAYLOAD) && (re_state != STREAM_PAYLOAD);
  assign close = record_valid && record_ready;

  // End an aborted job at once, unless its last group closes in this cycle
  // A group still at the normalizer is let through to its context, so done
  // waits for the normalizer to go idle.
  assign abort_hit = job.abort_valid && job_active && !ending && job.abort_slot == job_slot &&
      !(close && job_last_group);
  assign abort_cut = abort_hit && group_open && !close;

  // Drop every beat while the DMA flushes an aborted job, and then empty the input buffers
  // The DMA offers nothing more once its flush has ended, so the buffers only drain. Without
  // a DMA there is nothing to flush, which leaves the input buffers to the stray rules.
  if (DMA) begin : g_flush
    logic flush_seen;

    assign flushing = ending && (flush.busy || flush_seen);
    assign end_done = ending && record_ready && !flush.busy &&
        !(flush_seen && (ch_head_valid || re_head_valid));

    always_ff @(posedge clk) begin
      if (!rst_n || end_done) begin
        flush_seen <= 1'b0;
      end else if (ending && flush.busy) begin
        flush_seen <= 1'b1;
      end
    end
  end else begin : g_no_flush
    logic unused_flush;
    assign unused_flush = flush.busy;
    assign flushing     = 1'b0;
    assign end_done     = ending && record_ready;
  end

  // Take jobs, retiring placeholders at once
  // A start in a reset cycle has no effect, because the queue and the state of every
  // unit that watches the start are reset at the same edge.
  assign job.start_ready = !job_active;
  assign start_fire = job.start_valid && job.start_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_active     <= 1'b0;
      expected_group <= '0;
      ending         <= 1'b0;
      job.done_valid <= 1'b0;
      job.done_cut   <= 1'b0;
    end else begin
      job.done_valid <= (start_fire && job.placeholder) || (close && job_last_group) || end_done;
      job.done_cut   <= end_done;
      if (start_fire && !job.placeholder) begin
        job_active     <= 1'b1;
        expected_group <= '0;
      end else if (close) begin
        expected_group <= expected_group + 1'b1;
        if (job_last_group) begin
          job_active <= 1'b0;
        end
      end
      if (abort_hit) begin
        ending <= 1'b1;
      end else if (end_done) begin
        ending     <= 1'b0;
        job_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_fire) begin
      job.done_slot <= job.slot;
    end else if (close || end_done) begin
      job.done_slot <= job_slot;
    end
    if (start_fire && !job.placeholder) begin
      job_desc <= job.desc;
      job_slot <= job.slot;
    end
  end

  // Step each stream through header, payload and drop
  function automatic stream_state_e stream_next(
      stream_state_e state, logic stray_drop, logic header_pop, logic header_good,
      logic payload_take, logic drop_take, logic last, logic final_beat, logic malformed);
    stream_state_e next;
    next = state;
    case (state)
      STREAM_HEAD: begin
        if (stray_drop || (header_pop && !header_good)) begin
          next = last ? STREAM_HEAD : STREAM_DROP;
        end else if (header_pop) begin
          next = STREAM_PAYLOAD;
        end
      end
      STREAM_PAYLOAD: begin
        if (payload_take && last) begin
          next = STREAM_HEAD;
        end else if ((payload_take && final_beat) || malformed) begin
          next = STREAM_DROP;
        end
      end
      default: begin
        if (drop_take && last) begin
          next = STREAM_HEAD;
        end
      end
    endcase
    return next;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ch_state        <= STREAM_HEAD;
      re_state        <= STREAM_HEAD;
      group_open      <= 1'b0;
      group_malformed <= 1'b0;
    end else if (flushing) begin
      ch_state <= STREAM_HEAD;
      re_state <= STREAM_HEAD;
    end else begin
      // A cut group drops the rest of its packets like a malformed one
      ch_state <= stream_next(
          ch_state,
          ch_stray_drop,
          decide && (ch_class == CLASS_MATCH),
          !ahead && !header_length_bad,
          ch_payload_take,
          ch_drop_take,
          ch_head_last,
          ch_final,
          malformed_now || abort_cut
      );
      re_state <= stream_next(
          re_state,
          re_stray_drop,
          decide && (re_class == CLASS_MATCH),
          !ahead && !header_length_bad,
          re_payload_take,
          re_drop_take,
          re_head_last,
          re_final,
          malformed_now || abort_cut
      );
      if (decide) begin
        group_open      <= 1'b1;
        group_malformed <= ahead || header_length_bad;
      end else begin
        if (close || abort_cut) begin
          group_open <= 1'b0;
        end
        if (malformed_now) begin
          group_malformed <= 1'b1;
        end
      end
    end
  end

  // Note a read error that the DMA marked on a payload beat
  if (DMA) begin : g_read_error
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        group_bus_error <= 1'b0;
      end else if (!flushing) begin
        if (decide) begin
          group_bus_error <= 1'b0;
        end else if ((ch_payload_take && ch_head_user) || (re_payload_take && re_head_user)) begin
          group_bus_error <= 1'b1;
        end
      end
    end
  end else begin : g_no_read_error
    logic unused_user;
    assign unused_user     = ch_head_user ^ re_head_user;
    assign group_bus_error = 1'b0;
  end

  // Count full-scale components, saturating
  always_comb begin
    logic [IN_SAT_W+3:0] sum;
    sum = (IN_SAT_W + 4)'(sat_count);
    if (ch_payload_take) begin
      sum = sum + (IN_SAT_W + 4)'(full_scale_count(ch_head_data));
    end
    if (re_payload_take) begin
      sum = sum + (IN_SAT_W + 4)'(full_scale_count(re_head_data));
    end
    sat_next = (sum > (IN_SAT_W + 4)'({IN_SAT_W{1'b1}})) ? '1 : sum[IN_SAT_W-1:0];
  end

  // Count payload beats and gather channel statistics
  always_ff @(posedge clk) begin
    if (decide) begin
      ch_beat <= '0;
      re_beat <= '0;
      magnitude <= '0;
      y_magnitude <= '0;
      nonzero <= '0;
      sat_count <= '0;
    end else begin
      sat_count <= sat_next;
      if (ch_payload_take) begin
        ch_beat <= ch_beat + 1'b1;
        magnitude <= magnitude | magnitude_of(
            ch_head_data[15:0]
        ) | magnitude_of(
            ch_head_data[31:16]
        ) | magnitude_of(
            ch_head_data[47:32]
        ) | magnitude_of(
            ch_head_data[63:48]
        );
        if (ch_head_data != '0) begin
          nonzero[32'(ch_beat)>>LANE_SHIFT] <= 1'b1;
        end
      end
      if (re_payload_take) begin
        re_beat <= re_beat + 1'b1;
        y_magnitude <= y_magnitude | overflow_magnitude(re_head_data);
      end
    end
  end

  // Zero columns among the job's layers
  always_comb begin
    for (int l = 0; l < NT_MAX; l++) begin
      zero_layer[l] = (l < 32'(job_desc.layers)) && !nonzero[l];
    end
  end

  // Write REs behind the committed groups, and roll back a malformed group
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer  <= '0;
      commit_pointer <= '0;
      re_lane        <= '0;
    end else if (abort_cut) begin
      re_lane       <= '0;
      write_pointer <= commit_pointer;
    end else if (close) begin
      re_lane <= '0;
      if (group_zero) begin
        write_pointer <= commit_pointer;
      end else begin
        commit_pointer <= write_pointer;
      end
    end else if (re_payload_take) begin
      re_lane <= (32'(re_lane) == LANES - 1) ? '0 : re_lane + 1'b1;
      if (32'(re_lane) == LANES - 1) begin
        write_pointer <= write_pointer + 1'b1;
      end
    end
  end

  // Report the free RE slots to the DMA
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush.re_room <= '0;
    end else begin
      flush.re_room <= (RE_BUF_W + 1)'(RE_BUF_DEPTH) - occupancy;
    end
  end

  // Report the groups held ahead of the QRD: the open group, the normalizer's and the offer
  if (DMA) begin : g_channels_held
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flush.channels_held <= '0;
      end else begin
        flush.channels_held <= CHANNELS_HELD_W'(group_open) + CHANNELS_HELD_W'(!record_ready) +
            CHANNELS_HELD_W'(qrd.valid);
      end
    end
  end else begin : g_no_channels_held
    assign flush.channels_held = '0;
  end

  assign rebuf.write_enable   = re_payload_take;
  assign rebuf.write_address  = write_pointer[RE_BUF_W-1:0];
  assign rebuf.write_lane     = re_lane;
  assign rebuf.write_data     = re_head_data;
  assign rebuf.commit_pointer = commit_pointer;

  // Fault events of the reader, in code order
  always_comb begin
    fault_push[0]             = '0;
    fault_push[0].valid       = ahead || malformed_now;
    fault_push[0].code        = ahead ? FAULT_PKT_HEADER : FAULT_PKT_LENGTH;
    fault_push[0].job_id      = job_desc.job_id;
    fault_push[0].group_index = expected_group;

    fault_push[1]             = '0;
    fault_push[1].valid       = ch_stray_drop;
    fault_push[1].code        = FAULT_PKT_STRAY;
    fault_push[1].job_id      = ch_header.job_id;
    fault_push[1].group_index = ch_header.group_index;

    fault_push[2]             = '0;
    fault_push[2].valid       = re_stray_drop;
    fault_push[2].code        = FAULT_PKT_STRAY;
    fault_push[2].job_id      = re_header.job_id;
    fault_push[2].group_index = re_header.group_index;
  end

  pmd_normalize #(
      .NR    (NR),
      .NT_MAX(NT_MAX),
      .Y_W   (Y_W),
      .DMA   (DMA)
  ) u_normalize (
      .clk               (clk),
      .rst_n             (rst_n),
      .capture_enable    (ch_payload_take),
      .capture_beat      (CH_BEAT_W'(ch_beat)),
      .capture_data      (ch_head_data),
      .bank_busy         (bank_busy),
      .record_valid      (record_valid),
      .record_ready      (record_ready),
      .record_malformed  (group_zero),
      .record_bus_error  (group_bus_error),
      .record_desc       (job_desc),
      .record_slot       (job_slot),
      .record_group_index(expected_group),
      .record_job_last   (job_last_group),
      .record_magnitude  (magnitude),
      .record_zero_layer (zero_layer),
      .record_sat_count  (sat_count),
      .record_y_magnitude(y_magnitude),
      .ctx_free          (release_bus.ctx_free),
      .fault_room        (fault_room),
      .fault_sigma_zero  (fault_push[3]),
      .fault_zero_layer  (fault_push[4]),
      .fault_input_sat   (fault_push[5]),
      .fault_y_overflow  (fault_push[6]),
      .qrd               (qrd),
      .info              (info)
  );

  pmd_ingest_fault #(
      .SOURCES(FAULT_SOURCES),
      .DEPTH  (16)
  ) u_fault (
      .clk  (clk),
      .rst_n(rst_n),
      .push (fault_push),
      .room (fault_room),
      .fault(fault)
  );

  // Reserved header bits are ignored
  logic unused_header;
  assign unused_header = ^{ch_header.reserved_hi, ch_header.reserved_lo, re_header.reserved_hi,
                           re_header.reserved_lo};

  // A withdrawn offer needs no action here, and rob_free belongs to the RE issue
  logic unused_inputs;
  assign unused_inputs = job.start_withdraw ^ release_bus.rob_free;

endmodule
