// Output packer

module pmd_pack
  import pmd_pkg::*;
#(
    parameter int unsigned NT_MAX = 4,
    parameter bit          DMA    = 1'b0
) (
    input logic clk,
    input logic rst_n,

    pmd_llr_if.sink       lmmse,
    pmd_llr_if.sink       kbest,
    pmd_grp_info_if.sink  info,
    pmd_grp_param_if.sink param,

    pmd_axis_if.source    llr,
    pmd_status_if.source  status,
    pmd_release_if.source release_bus,
    pmd_abort_if.pack     abort_bus
);

  localparam int unsigned LAYER_W = (NT_MAX > 1) ? $clog2(NT_MAX) : 1;
  localparam int unsigned RE_BYTES = NT_MAX * Q_MAX;
  localparam int unsigned RE_BYTES_W = $clog2(RE_BYTES + 1);
  localparam int unsigned RE_SAT_W = $clog2(RE_BYTES + 1);
  localparam int unsigned ROB_WORD_W = RE_BYTES * LLR_W + RE_SAT_W + 5;
  localparam int unsigned SOURCES = 2;

  // Group information by context
  logic       [           CTX-1:0] ctx_held;
  logic       [        SLOT_W-1:0] ctx_slot           [    CTX];
  logic       [      JOB_ID_W-1:0] ctx_job_id         [    CTX];
  logic       [   GROUP_IDX_W-1:0] ctx_group_index    [    CTX];
  logic                            ctx_job_last       [    CTX];
  logic                            ctx_malformed      [    CTX];
  logic       [    RE_BYTES_W-1:0] ctx_re_bytes       [    CTX];
  logic       [        GAIN_W-1:0] ctx_gain           [    CTX];
  logic       [        CLIP_W-1:0] ctx_clip           [    CTX];
  logic       [    RE_COUNT_W-1:0] ctx_re_count       [    CTX];
  logic       [         EXP_W-1:0] ctx_exponent       [    CTX];
  logic       [      IN_SAT_W-1:0] ctx_input_sat_count[    CTX];
  logic                            ctx_sigma_zero     [    CTX];
  logic                            ctx_input_sat      [    CTX];
  logic       [        NT_MAX-1:0] ctx_zero_layer     [    CTX];
  logic                            ctx_zero_flag      [    CTX];
  logic                            info_zero_flag;

  // Group parameters by context
  logic       [       LAYER_W-1:0] ctx_perm           [    CTX] [NT_MAX];
  logic                            ctx_kbest          [    CTX];
  logic                            ctx_rank_deficient [    CTX];
  logic                            ctx_recip_sat      [    CTX];

  // REs the issue gave each context
  logic       [           CTX-1:0] ctx_issue_done;
  logic       [    RE_COUNT_W-1:0] ctx_issued         [    CTX];

  // Converters
  logic       [         CTX_W-1:0] lookup_ctx         [SOURCES];
  logic       [       SOURCES-1:0] write_valid;
  logic       [       SOURCES-1:0] write_grant;
  logic       [         ROB_W-1:0] write_seq          [SOURCES];
  logic       [RE_BYTES*LLR_W-1:0] write_bytes        [SOURCES];
  logic       [      RE_SAT_W-1:0] write_sat          [SOURCES];
  logic       [               4:0] write_y_overflow   [SOURCES];

  // Reorder buffer
  logic       [     ROB_DEPTH-1:0] rob_ready;
  logic                            rob_write;
  logic       [         ROB_W-1:0] rob_write_seq;
  logic       [    ROB_WORD_W-1:0] rob_write_word;
  logic                            rob_read;
  logic       [         ROB_W-1:0] rob_read_seq;
  logic       [    ROB_WORD_W-1:0] rob_read_word;

  // Drain
  logic       [         CTX_W-1:0] drain_ctx;
  logic       [        SLOT_W-1:0] drain_slot;
  logic                            drain_bus_error;
  logic       [         CTX_W-1:0] free_ctx;
  logic                            free_now;
  grp_flags_t                      drain_flags;
  logic       [         CTX_W-1:0] tail_ctx;
  logic                            status_offered;

  // Flag a zero-energy layer among the group's layers for the status word
  always_comb begin
    info_zero_flag = 1'b0;
    for (int layer = 0; layer < NT_MAX; layer++) begin
      if (4'(layer) < info.layers && info.zero_layer[layer]) begin
        info_zero_flag = 1'b1;
      end
    end
  end

  // Copy group information at allocation
  always_ff @(posedge clk) begin
    if (info.valid) begin
      ctx_slot[info.ctx] <= info.slot;
      ctx_job_id[info.ctx] <= info.job_id;
      ctx_group_index[info.ctx] <= info.group_index;
      ctx_job_last[info.ctx] <= info.job_last;
      ctx_malformed[info.ctx] <= info.malformed;
      ctx_re_bytes[info.ctx] <= RE_BYTES_W'(info.layers) * RE_BYTES_W'(bits_per_symbol(
          info.modulation
      ));
      ctx_gain[info.ctx] <= info.gain;
      ctx_clip[info.ctx] <= info.clip;
      ctx_re_count[info.ctx] <= info.re_count;
      ctx_exponent[info.ctx] <= info.exponent;
      ctx_input_sat_count[info.ctx] <= info.input_sat_count;
      ctx_sigma_zero[info.ctx] <= info.sigma_zero;
      ctx_input_sat[info.ctx] <= info.input_sat;
      ctx_zero_layer[info.ctx] <= info.zero_layer;
      ctx_zero_flag[info.ctx] <= info_zero_flag;
    end
  end

  // Keep read errors, which only the DMA marks
  if (DMA) begin : g_bus_error
    logic ctx_bus_error[CTX];

    always_ff @(posedge clk) begin
      if (info.valid) begin
        ctx_bus_error[info.ctx] <= info.bus_error;
      end
    end

    assign drain_bus_error = ctx_bus_error[drain_ctx];
  end else begin : g_no_bus_error
    logic unused_bus_error;
    assign unused_bus_error = info.bus_error;
    assign drain_bus_error  = 1'b0;
  end

  // Only the DMA sideband carries the slot of the group at the drain
  assign drain_slot = DMA ? ctx_slot[drain_ctx] : '0;

  // Copy group parameters when the context is ready
  always_ff @(posedge clk) begin
    if (param.store[PARAM_PACK]) begin
      ctx_perm[param.ctx]           <= param.perm;
      ctx_kbest[param.ctx]          <= param.kbest;
      ctx_rank_deficient[param.ctx] <= param.rank_deficient;
      ctx_recip_sat[param.ctx]      <= param.recip_sat;
    end
  end

  // Note where the RE issue left each context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_issue_done <= '0;
    end else begin
      if (info.valid) begin
        ctx_issue_done[info.ctx] <= 1'b0;
      end
      if (abort_bus.issue_end_valid) begin
        ctx_issue_done[abort_bus.issue_end_ctx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (abort_bus.issue_end_valid) begin
      ctx_issued[abort_bus.issue_end_ctx] <= abort_bus.issue_end_count;
    end
  end

  // Report the slots that still hold a context
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      abort_bus.slot_busy[slot] = 1'b0;
      for (int ctx = 0; ctx < CTX; ctx++) begin
        if (ctx_held[ctx] && ctx_slot[ctx] == SLOT_W'(slot)) begin
          abort_bus.slot_busy[slot] = 1'b1;
        end
      end
    end
  end

  // Show the job queue a job's last status beat while it is offered
  assign abort_bus.last_offered      = status_offered && ctx_job_last[free_ctx];
  assign abort_bus.last_offered_slot = ctx_slot[free_ctx];

  // Hold a context from allocation until its status beat has left
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_held <= '0;
    end else begin
      if (free_now) begin
        ctx_held[free_ctx] <= 1'b0;
      end
      if (info.valid) begin
        ctx_held[info.ctx] <= 1'b1;
      end
    end
  end

  // Convert each detector's LLRs into reorder buffer words
  pmd_pack_convert #(
      .NT_MAX(NT_MAX)
  ) u_convert_lmmse (
      .clk             (clk),
      .rst_n           (rst_n),
      .source          (lmmse),
      .lookup_ctx      (lookup_ctx[0]),
      .gain            (ctx_gain[lookup_ctx[0]]),
      .clip            (ctx_clip[lookup_ctx[0]]),
      .zero_layer      (ctx_zero_layer[lookup_ctx[0]]),
      .perm            (ctx_perm[lookup_ctx[0]]),
      .write_valid     (write_valid[0]),
      .write_grant     (write_grant[0]),
      .write_seq       (write_seq[0]),
      .write_bytes     (write_bytes[0]),
      .write_sat       (write_sat[0]),
      .write_y_overflow(write_y_overflow[0])
  );

  pmd_pack_convert #(
      .NT_MAX(NT_MAX)
  ) u_convert_kbest (
      .clk             (clk),
      .rst_n           (rst_n),
      .source          (kbest),
      .lookup_ctx      (lookup_ctx[1]),
      .gain            (ctx_gain[lookup_ctx[1]]),
      .clip            (ctx_clip[lookup_ctx[1]]),
      .zero_layer      (ctx_zero_layer[lookup_ctx[1]]),
      .perm            (ctx_perm[lookup_ctx[1]]),
      .write_valid     (write_valid[1]),
      .write_grant     (write_grant[1]),
      .write_seq       (write_seq[1]),
      .write_bytes     (write_bytes[1]),
      .write_sat       (write_sat[1]),
      .write_y_overflow(write_y_overflow[1])
  );

  // Grant the single write port. A converter finishes at most one RE per
  // layer walk, so the one that loses waits a single cycle.
  assign write_grant[0] = write_valid[0];
  assign write_grant[1] = write_valid[1] && !write_valid[0];

  assign rob_write = |write_valid;
  assign rob_write_seq = write_valid[0] ? write_seq[0] : write_seq[1];
  assign rob_write_word = write_valid[0] ?
      {write_y_overflow[0], write_sat[0], write_bytes[0]} :
      {write_y_overflow[1], write_sat[1], write_bytes[1]};

  // Track written entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rob_ready <= '0;
    end else begin
      if (rob_read) begin
        rob_ready[rob_read_seq] <= 1'b0;
      end
      if (rob_write) begin
        rob_ready[rob_write_seq] <= 1'b1;
      end
    end
  end

  pmd_ram_1r1w #(
      .DEPTH(ROB_DEPTH),
      .WIDTH(ROB_WORD_W)
  ) u_rob (
      .clk          (clk),
      .write_enable (rob_write),
      .write_address(rob_write_seq),
      .write_data   (rob_write_word),
      .read_enable  (rob_read),
      .read_address (rob_read_seq),
      .read_data    (rob_read_word)
  );

  // Collect the flags known before the first RE
  always_comb begin
    drain_flags                = '0;
    drain_flags.sigma_zero     = ctx_sigma_zero[drain_ctx];
    drain_flags.rank_deficient = ctx_rank_deficient[drain_ctx];
    drain_flags.input_sat      = ctx_input_sat[drain_ctx];
    drain_flags.kbest          = ctx_kbest[drain_ctx];
    drain_flags.recip_sat      = ctx_recip_sat[drain_ctx];
    drain_flags.zero_layer     = ctx_zero_flag[drain_ctx];
  end

  pmd_pack_drain #(
      .NT_MAX(NT_MAX),
      .DMA   (DMA)
  ) u_drain (
      .clk                  (clk),
      .rst_n                (rst_n),
      .drain_ctx            (drain_ctx),
      .group_held           (ctx_held[drain_ctx]),
      .group_malformed      (ctx_malformed[drain_ctx]),
      .group_bus_error      (drain_bus_error),
      .group_slot           (drain_slot),
      .group_re_count       (ctx_re_count[drain_ctx]),
      .group_re_bytes       (ctx_re_bytes[drain_ctx]),
      .group_job_id         (ctx_job_id[drain_ctx]),
      .group_index          (ctx_group_index[drain_ctx]),
      .group_exponent       (ctx_exponent[drain_ctx]),
      .group_input_sat_count(ctx_input_sat_count[drain_ctx]),
      .group_flags          (drain_flags),
      .group_aborted        (abort_bus.job_aborted[ctx_slot[drain_ctx]]),
      .group_issue_done     (ctx_issue_done[drain_ctx]),
      .group_issued         (ctx_issued[drain_ctx]),
      .free_ctx             (free_ctx),
      .free_now             (free_now),
      .free_slot            (ctx_slot[free_ctx]),
      .free_job_last        (ctx_job_last[free_ctx]),
      .free_kbest           (ctx_kbest[free_ctx]),
      .free_re_count        (ctx_re_count[free_ctx]),
      .tail_ctx             (tail_ctx),
      .status_offered       (status_offered),
      .tail_aborted         (abort_bus.job_aborted[ctx_slot[tail_ctx]]),
      .read_enable          (rob_read),
      .read_seq             (rob_read_seq),
      .entry_ready          (rob_ready[rob_read_seq]),
      .read_bytes           (rob_read_word[RE_BYTES*LLR_W-1:0]),
      .read_sat             (rob_read_word[RE_BYTES*LLR_W+:RE_SAT_W]),
      .read_y_overflow      (rob_read_word[ROB_WORD_W-1-:5]),
      .llr                  (llr),
      .status               (status),
      .release_bus          (release_bus)
  );

endmodule
