// Packer drain and LLR stream

module pmd_pack_drain
  import pmd_pkg::*;
#(
    parameter  int unsigned NT_MAX     = 4,
    parameter  bit          DMA        = 1'b0,
    localparam int unsigned RE_BYTES   = NT_MAX * Q_MAX,
    localparam int unsigned RE_SAT_W   = $clog2(RE_BYTES + 1),
    localparam int unsigned RE_BYTES_W = $clog2(RE_BYTES + 1)
) (
    input logic clk,
    input logic rst_n,

    // Group at the drain
    output logic       [      CTX_W-1:0] drain_ctx,
    input  logic                         group_held,
    input  logic                         group_malformed,
    input  logic                         group_bus_error,
    input  logic       [     SLOT_W-1:0] group_slot,
    input  logic       [ RE_COUNT_W-1:0] group_re_count,
    input  logic       [ RE_BYTES_W-1:0] group_re_bytes,
    input  logic       [   JOB_ID_W-1:0] group_job_id,
    input  logic       [GROUP_IDX_W-1:0] group_index,
    input  logic       [      EXP_W-1:0] group_exponent,
    input  logic       [   IN_SAT_W-1:0] group_input_sat_count,
    input  grp_flags_t                   group_flags,
    input  logic                         group_aborted,
    input  logic                         group_issue_done,
    input  logic       [ RE_COUNT_W-1:0] group_issued,

    // Group whose status beat leaves next
    output logic [     CTX_W-1:0] free_ctx,
    output logic                  free_now,
    input  logic [    SLOT_W-1:0] free_slot,
    input  logic                  free_job_last,
    input  logic                  free_kbest,
    input  logic [RE_COUNT_W-1:0] free_re_count,

    // Status beat queued behind the one offered
    output logic [CTX_W-1:0] tail_ctx,
    output logic             status_offered,
    input  logic             tail_aborted,

    // Reorder buffer read port
    output logic                      read_enable,
    output logic [         ROB_W-1:0] read_seq,
    input  logic                      entry_ready,
    input  logic [RE_BYTES*LLR_W-1:0] read_bytes,
    input  logic [      RE_SAT_W-1:0] read_sat,
    input  logic [               4:0] read_y_overflow,

    pmd_axis_if.source    llr,
    pmd_status_if.source  status,
    pmd_release_if.source release_bus
);

  localparam int unsigned BEAT_BYTES = LLRS_PER_BEAT;
  localparam int unsigned ACC_BYTES = RE_BYTES + BEAT_BYTES;
  localparam int unsigned ACC_W = ACC_BYTES * LLR_W;
  localparam int unsigned FILL_W = $clog2(ACC_BYTES + 1);
  localparam int unsigned OFFSET_W = $clog2(BEAT_BYTES);
  localparam int unsigned Y_SUM_W = IN_SAT_W;
  localparam int unsigned FIFO_DEPTH = 2;

  typedef struct packed {
    logic [AXIS_W-1:0] data;
    logic              status;
  } beat_t;

  // Group being drained
  logic         [     ROB_W-1:0] drain_seq;
  logic                          group_active;
  logic                          group_zero;
  logic                          group_failed;
  logic         [RE_BYTES_W-1:0] group_bytes;
  logic         [RE_COUNT_W-1:0] fetch_left;
  logic         [RE_COUNT_W-1:0] append_left;
  logic         [   Y_SUM_W-1:0] y_sum;
  logic         [ LLR_SAT_W-1:0] sat_sum;

  // RE read from the reorder buffer, then waiting at its output
  logic                          fetch_flight;
  logic                          flight_zero;
  logic                          pending_valid;
  logic                          pending_zero;

  // Byte accumulator, zero above the fill level
  logic         [     ACC_W-1:0] acc_bytes;
  logic         [    FILL_W-1:0] acc_fill;
  logic         [    FILL_W-1:0] fill_after_emit;
  logic         [     ACC_W-1:0] bytes_after_emit;
  logic         [     ACC_W-1:0] append_bytes;

  // Output FIFO
  beat_t                         fifo             [FIFO_DEPTH];
  logic         [           1:0] fifo_count;
  logic                          fifo_write_ptr;
  logic                          fifo_read_ptr;
  logic                          fifo_pop;
  beat_t                         fifo_in;

  // Step decisions
  logic                          start;
  logic                          fifo_space;
  logic                          appends_done;
  logic                          data_emit;
  logic                          status_emit;
  logic                          take;
  logic                          fetch;
  logic                          fetch_wait;
  logic                          read_decision;
  status_word_t                  status_word;

  // Aborted group
  logic                          cut;
  logic                          cut_ready;
  logic         [RE_COUNT_W-1:0] reads_left;

  // Queued beats
  beat_t                         head;
  llr_user_t                     head_user;
  status_word_t                  tail_word;
  logic                          tail_rewrite;
  logic                          tail_drop;
  grp_code_e                     sent_code;

  // Drain an aborted group without output
  // Its REs already issued still arrive at the reorder buffer, so exactly
  // those are read and dropped before its status beat, to keep the read
  // sequence and the credits in step.
  assign cut = group_active && group_aborted;
  assign cut_ready = group_zero || group_issue_done;
  assign reads_left = group_zero ? '0 : group_issued - (group_re_count - fetch_left);

  // Decide this cycle's emit, append and fetch
  assign appends_done = append_left == '0;
  assign start = !group_active && group_held;
  assign fifo_space = fifo_count < 2'(FIFO_DEPTH);
  assign data_emit = group_active && !cut && fifo_space &&
      (acc_fill >= FILL_W'(BEAT_BYTES) || (appends_done && acc_fill != '0));
  assign status_emit = group_active && fifo_space &&
      (cut ? (cut_ready && reads_left == '0 && !fetch_flight && !pending_valid) :
      (appends_done && acc_fill == '0));
  assign fill_after_emit = !data_emit ? acc_fill :
      (acc_fill >= FILL_W'(BEAT_BYTES)) ? acc_fill - FILL_W'(BEAT_BYTES) : '0;
  assign take = pending_valid && (cut || fill_after_emit < FILL_W'(BEAT_BYTES));

  // Register the fetch decision, so that the buffer macros read from flops
  // A fetch decided in one cycle reads in the next and its entry waits at the output in the
  // cycle after. No fetch is decided while one is in flight, so the output is taken before
  // the next read replaces it, and the drain fetches at most one entry every two cycles.
  assign fetch_wait = fetch_flight || (pending_valid && !take);
  assign fetch = group_active && !fetch_wait && (group_zero || entry_ready) &&
      (cut ? (cut_ready && reads_left != '0) : (fetch_left != '0));
  assign read_decision = fetch && !group_zero;
  assign read_seq = drain_seq;

  // Shift out a beat and append the next RE behind the remaining bytes
  assign bytes_after_emit = data_emit ? acc_bytes >> AXIS_W : acc_bytes;

  always_comb begin
    append_bytes = '0;
    for (int position = 0; position < RE_BYTES; position++) begin
      if (!pending_zero && RE_BYTES_W'(position) < group_bytes) begin
        append_bytes[position*LLR_W+:LLR_W] = read_bytes[position*LLR_W+:LLR_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cut) begin
      acc_fill <= '0;
    end else if (take) begin
      acc_fill <= fill_after_emit + FILL_W'(group_bytes);
    end else begin
      acc_fill <= fill_after_emit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cut) begin
      acc_bytes <= '0;
    end else if (take) begin
      acc_bytes <= bytes_after_emit | (append_bytes << (LLR_W * fill_after_emit[OFFSET_W-1:0]));
    end else begin
      acc_bytes <= bytes_after_emit;
    end
  end

  // Walk the groups in context order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_ctx     <= '0;
      drain_seq     <= '0;
      group_active  <= 1'b0;
      group_zero    <= 1'b0;
      group_bytes   <= '0;
      fetch_left    <= '0;
      append_left   <= '0;
      fetch_flight  <= 1'b0;
      flight_zero   <= 1'b0;
      read_enable   <= 1'b0;
      pending_valid <= 1'b0;
      pending_zero  <= 1'b0;
      y_sum         <= '0;
      sat_sum       <= '0;
    end else begin
      if (start) begin
        group_active <= 1'b1;
        group_zero   <= group_malformed;
        group_bytes  <= group_re_bytes;
        fetch_left   <= group_re_count;
        append_left  <= group_re_count;
        y_sum        <= '0;
        sat_sum      <= '0;
      end
      if (status_emit) begin
        group_active <= 1'b0;
        drain_ctx    <= drain_ctx + 1'b1;
      end
      fetch_flight <= fetch;
      flight_zero  <= group_zero;
      read_enable  <= read_decision;
      if (fetch) begin
        fetch_left <= fetch_left - 1'b1;
      end
      if (fetch_flight) begin
        pending_zero <= flight_zero;
      end
      if (read_enable) begin
        drain_seq <= drain_seq + 1'b1;
      end
      if (fetch_flight) begin
        pending_valid <= 1'b1;
      end else if (take) begin
        pending_valid <= 1'b0;
      end
      if (take) begin
        append_left <= append_left - 1'b1;
      end
      if (take && !pending_zero) begin
        y_sum   <= saturating_add_y(y_sum, read_y_overflow);
        sat_sum <= saturating_add_sat(sat_sum, read_sat);
      end
    end
  end

  // Remember a read error of the group for its status code
  if (DMA) begin : g_failed
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        group_failed <= 1'b0;
      end else if (start) begin
        group_failed <= group_bus_error;
      end
    end
  end else begin : g_no_failed
    logic unused_bus_error;
    assign unused_bus_error = group_bus_error;
    assign group_failed     = 1'b0;
  end

  function automatic logic [Y_SUM_W-1:0] saturating_add_y(logic [Y_SUM_W-1:0] sum,
                                                          logic [4:0] count);
    logic [Y_SUM_W:0] total;
    total = {1'b0, sum} + (Y_SUM_W + 1)'(count);
    return total[Y_SUM_W] ? '1 : total[Y_SUM_W-1:0];
  endfunction

  function automatic logic [LLR_SAT_W-1:0] saturating_add_sat(logic [LLR_SAT_W-1:0] sum,
                                                              logic [RE_SAT_W-1:0] count);
    logic [LLR_SAT_W:0] total;
    total = {1'b0, sum} + (LLR_SAT_W + 1)'(count);
    return total[LLR_SAT_W] ? '1 : total[LLR_SAT_W-1:0];
  endfunction

  // Build the group status word
  always_comb begin
    logic [IN_SAT_W:0] input_sat;
    input_sat               = {1'b0, group_input_sat_count} + (IN_SAT_W + 1)'(y_sum);
    status_word             = '0;
    status_word.job_id      = group_job_id;
    status_word.group_index = group_index;
    if (cut) begin
      status_word.code = GRP_ABORTED;
    end else if (group_zero) begin
      status_word.code = group_failed ? GRP_BUS_ERROR : GRP_MALFORMED;
    end else begin
      status_word.code             = GRP_OK;
      status_word.flags            = group_flags;
      status_word.flags.y_overflow = y_sum != '0;
      status_word.flags.llr_sat    = sat_sum != '0;
      status_word.exponent         = group_exponent;
      status_word.input_sat_count  = input_sat[IN_SAT_W] ? '1 : input_sat[IN_SAT_W-1:0];
      status_word.llr_sat_count    = sat_sum;
    end
  end

  // Queue data and status beats
  always_comb begin
    fifo_in.data   = status_emit ? AXIS_W'(status_word) : acc_bytes[AXIS_W-1:0];
    fifo_in.status = status_emit;
  end

  assign fifo_pop = llr.tvalid && llr.tready;

  // Turn a queued status beat of an aborted group into an ABORTED one
  // Only the beat behind the offered one is changed, because an offered beat
  // must stay stable until its handshake.
  assign head = fifo[fifo_read_ptr];
  assign tail_ctx = head.status ? free_ctx + 1'b1 : free_ctx;
  assign tail_rewrite = fifo_count == 2'(FIFO_DEPTH) && fifo[!fifo_read_ptr].status && tail_aborted;

  // Drop a queued data beat of an aborted group
  // The beat was never offered, and its group closes with the ABORTED status
  // beat that the drain emits next, so nothing of it may leave after the abort.
  assign tail_drop = fifo_count == 2'(FIFO_DEPTH) && !fifo[!fifo_read_ptr].status && tail_aborted;

  always_comb begin
    tail_word                 = status_word_t'(fifo[!fifo_read_ptr].data);
    tail_word.code            = GRP_ABORTED;
    tail_word.flags           = '0;
    tail_word.exponent        = '0;
    tail_word.input_sat_count = '0;
    tail_word.llr_sat_count   = '0;
  end

  always_ff @(posedge clk) begin
    if (data_emit || status_emit) begin
      fifo[fifo_write_ptr] <= fifo_in;
    end
    if (tail_rewrite) begin
      fifo[!fifo_read_ptr].data <= AXIS_W'(tail_word);
    end
  end

  // Mark each queued beat with its group for the DMA
  if (DMA) begin : g_sideband
    logic [     SLOT_W-1:0] fifo_slot       [FIFO_DEPTH];
    logic [GROUP_IDX_W-1:0] fifo_group_index[FIFO_DEPTH];

    always_ff @(posedge clk) begin
      if (data_emit || status_emit) begin
        fifo_slot[fifo_write_ptr]        <= group_slot;
        fifo_group_index[fifo_write_ptr] <= group_index;
      end
    end

    assign head_user.slot        = fifo_slot[fifo_read_ptr];
    assign head_user.group_index = fifo_group_index[fifo_read_ptr];
  end else begin : g_no_sideband
    logic unused_slot;
    assign unused_slot           = ^group_slot;
    assign head_user.slot        = '0;
    assign head_user.group_index = '0;
  end

  assign head_user.status = head.status;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_count     <= '0;
      fifo_write_ptr <= 1'b0;
      fifo_read_ptr  <= 1'b0;
    end else begin
      fifo_count <= fifo_count + 2'(data_emit || status_emit) - 2'(fifo_pop) - 2'(tail_drop);
      if ((data_emit || status_emit) != tail_drop) begin
        fifo_write_ptr <= !fifo_write_ptr;
      end
      if (fifo_pop) begin
        fifo_read_ptr <= !fifo_read_ptr;
      end
    end
  end

  // Drive the stream. Valid is forced low while reset is asserted, because the
  // count register only clears at the first clock edge of the reset.
  assign llr.tvalid = rst_n && fifo_count != '0;
  assign llr.tdata = head.data;
  // The status beat closes its group
  assign llr.tlast = head.status;
  assign llr.tuser = head_user;

  // Release the context after its status beat has left
  assign free_now = fifo_pop && head.status;
  assign status_offered = llr.tvalid && head.status;
  assign sent_code = grp_code_e'(head.data[3:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_ctx             <= '0;
      status.valid         <= 1'b0;
      release_bus.ctx_free <= 1'b0;
      release_bus.rob_free <= 1'b0;
    end else begin
      if (free_now) begin
        free_ctx <= free_ctx + 1'b1;
      end
      status.valid         <= free_now;
      release_bus.ctx_free <= free_now;
      release_bus.rob_free <= read_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (free_now) begin
      status.slot     <= free_slot;
      status.code     <= sent_code;
      status.job_last <= free_job_last;
      status.kbest    <= free_kbest && sent_code == GRP_OK;
      status.re_count <= free_re_count;
    end
  end

  // Report nothing pending, because the pulse follows the beat out of the core
  assign status.pending = '0;

endmodule
