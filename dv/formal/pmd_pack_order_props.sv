// Packer drain order formal harness

module pmd_pack_order_props
  import pmd_pkg::*;
#(
    parameter  int unsigned NT_MAX     = NT_MAX_HS,
    localparam int unsigned RE_BYTES   = NT_MAX * Q_MAX,
    localparam int unsigned RE_SAT_W   = $clog2(RE_BYTES + 1),
    localparam int unsigned RE_BYTES_W = $clog2(RE_BYTES + 1)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            alloc_valid,
    input logic       [    RE_COUNT_W-1:0] alloc_re_count,
    input logic       [    RE_BYTES_W-1:0] alloc_re_bytes,
    input logic                            alloc_malformed,
    input logic                            alloc_aborted,
    input logic                            abort_valid,
    input logic       [         CTX_W-1:0] abort_ctx,
    input logic                            issue_go,
    input logic                            cut_go,
    input logic                            entry_written,
    input logic                            llr_tready,
    input logic                            group_bus_error,
    input logic       [        SLOT_W-1:0] group_slot,
    input logic       [      JOB_ID_W-1:0] group_job_id,
    input logic       [   GROUP_IDX_W-1:0] group_index,
    input logic       [         EXP_W-1:0] group_exponent,
    input logic       [      IN_SAT_W-1:0] group_input_sat_count,
    input grp_flags_t                      group_flags,
    input logic       [        SLOT_W-1:0] free_slot,
    input logic                            free_job_last,
    input logic                            free_kbest,
    input logic       [    RE_COUNT_W-1:0] free_re_count,
    input logic       [RE_BYTES*LLR_W-1:0] read_bytes,
    input logic       [      RE_SAT_W-1:0] read_sat,
    input logic       [               4:0] read_y_overflow
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned BEATS_W = 8;
  localparam int unsigned BYTES_W = 12;
  localparam int unsigned BEAT_BYTES = LLRS_PER_BEAT;

  logic first_cycle;

  pmd_axis_if #(
      .DATA_W(AXIS_W),
      .USER_W(LLR_USER_W)
  ) u_llr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_status_if u_status (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_release_if u_release (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign u_llr.tready = llr_tready;

  // Group table of the packer, by context
  logic [       CTX-1:0] ctx_malformed;
  logic [       CTX-1:0] ctx_aborted;
  logic [       CTX-1:0] ctx_issue_done;
  logic [RE_COUNT_W-1:0] ctx_re_count      [CTX];
  logic [RE_BYTES_W-1:0] ctx_re_bytes      [CTX];
  logic [RE_COUNT_W-1:0] ctx_issued        [CTX];

  // Issue order of each context's REs
  logic [   COUNT_W-1:0] ctx_first         [CTX];
  logic [RE_COUNT_W-1:0] ctx_count         [CTX];
  logic [   BEATS_W-1:0] ctx_beats         [CTX];

  // Contexts held, and the RE issue's walk over them
  logic [     CTX_W-1:0] alloc_ctx;
  logic [       CTX_W:0] held_count;
  logic [     CTX_W-1:0] issue_ctx;
  logic [       CTX_W:0] issue_passed;
  logic [RE_COUNT_W-1:0] issue_index;
  logic [       ROB_W:0] outstanding;
  logic [   COUNT_W-1:0] issued_total;
  logic [   COUNT_W-1:0] reads_total;
  logic                  issue_held;
  logic                  issue_skip;
  logic                  issue;
  logic                  issue_last;
  logic                  issue_cut;
  logic                  issue_finish;
  logic                  end_valid;
  logic [     CTX_W-1:0] end_ctx;
  logic [RE_COUNT_W-1:0] end_count;
  logic                  alloc;
  logic                  read_before;

  // Drain walk as seen from outside
  logic [RE_COUNT_W-1:0] group_reads;
  logic [RE_COUNT_W-1:0] group_takes;
  logic [   BYTES_W-1:0] group_bytes_taken;
  logic [   BEATS_W-1:0] group_beats;
  logic [   BEATS_W-1:0] out_beats;
  logic [   COUNT_W-1:0] unread;

  logic                  drain_start;
  logic                  drain_read;
  logic                  drain_take;
  logic                  drain_data;
  logic                  drain_status;
  logic                  drain_cut;
  logic                  drain_zero;
  logic [     CTX_W-1:0] drain_ctx;
  logic [     CTX_W-1:0] free_ctx;
  logic [     CTX_W-1:0] tail_ctx;
  logic                  free_now;
  logic                  read_enable;
  logic [     ROB_W-1:0] read_seq;
  logic                  entry_ready;

  function automatic logic held(logic [CTX_W-1:0] context_index, logic [CTX_W-1:0] oldest,
                                logic [CTX_W:0] count);
    return (CTX_W + 1)'(CTX_W'(context_index - oldest)) < count;
  endfunction

  pmd_pack_drain #(
      .NT_MAX(NT_MAX),
      .DMA   (1'b0)
  ) u_drain (
      .clk                  (clk),
      .rst_n                (rst_n),
      .drain_ctx            (drain_ctx),
      .group_held           (held(drain_ctx, free_ctx, held_count)),
      .group_malformed      (ctx_malformed[drain_ctx]),
      .group_bus_error      (group_bus_error),
      .group_slot           (group_slot),
      .group_re_count       (ctx_re_count[drain_ctx]),
      .group_re_bytes       (ctx_re_bytes[drain_ctx]),
      .group_job_id         (group_job_id),
      .group_index          (group_index),
      .group_exponent       (group_exponent),
      .group_input_sat_count(group_input_sat_count),
      .group_flags          (group_flags),
      .group_aborted        (ctx_aborted[drain_ctx]),
      .group_issue_done     (ctx_issue_done[drain_ctx]),
      .group_issued         (ctx_issued[drain_ctx]),
      .free_ctx             (free_ctx),
      .free_now             (free_now),
      .free_slot            (free_slot),
      .free_job_last        (free_job_last),
      .free_kbest           (free_kbest),
      .free_re_count        (free_re_count),
      .tail_ctx             (tail_ctx),
      .status_offered       (),
      .tail_aborted         (ctx_aborted[tail_ctx]),
      .read_enable          (read_enable),
      .read_seq             (read_seq),
      .entry_ready          (entry_ready),
      .read_bytes           (read_bytes),
      .read_sat             (read_sat),
      .read_y_overflow      (read_y_overflow),
      .llr                  (u_llr.source),
      .status               (u_status.source),
      .release_bus          (u_release.source)
  );

  assign drain_start  = u_drain.start;
  assign drain_read   = read_enable;
  assign drain_take   = u_drain.take;
  assign drain_data   = u_drain.data_emit;
  assign drain_status = u_drain.status_emit;
  assign drain_cut    = u_drain.cut;
  assign drain_zero   = u_drain.group_zero;

  // Start in reset, and let reset come again at any cycle
  initial first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  r_reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  // Allocate in order while a context is free, with a group of 1 to 48 REs
  assign alloc = alloc_valid && held_count < (CTX_W + 1)'(CTX);

  r_alloc_sizes :
  assume property (@(posedge clk) !alloc_valid ||
                   alloc_re_count != '0 && 32'(alloc_re_count) <= MAX_GROUP_RES &&
                   alloc_re_bytes != '0 && 32'(alloc_re_bytes) <= RE_BYTES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_ctx  <= '0;
      held_count <= '0;
    end else begin
      if (alloc) begin
        alloc_ctx <= alloc_ctx + 1'b1;
      end
      held_count <= held_count + (CTX_W + 1)'(alloc) - (CTX_W + 1)'(free_now);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      ctx_malformed[alloc_ctx] <= alloc_malformed;
      ctx_re_count[alloc_ctx]  <= alloc_re_count;
      ctx_re_bytes[alloc_ctx]  <= alloc_re_bytes;
    end
  end

  // Keep an abort until the context is allocated again, as the slot's bit is
  always_ff @(posedge clk) begin
    if (abort_valid) begin
      ctx_aborted[abort_ctx] <= 1'b1;
    end
    if (alloc) begin
      ctx_aborted[alloc_ctx] <= alloc_aborted;
    end
  end

  // Issue REs as the RE issue does: in context order, seqs in order, a
  // malformed group skipped, an aborted group cut short, credits from rob_free
  assign issue_held = issue_passed < held_count;
  assign issue_skip = issue_held && ctx_malformed[issue_ctx];
  assign issue = issue_held && !ctx_malformed[issue_ctx] && !ctx_aborted[issue_ctx] &&
      issue_go && outstanding < (ROB_W + 1)'(ROB_DEPTH);
  assign issue_last = issue_index == ctx_re_count[issue_ctx] - 1'b1;
  assign issue_cut = issue_held && !ctx_malformed[issue_ctx] && ctx_aborted[issue_ctx] && cut_go;
  assign issue_finish = issue_skip || issue_cut || (issue && issue_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_ctx    <= '0;
      issue_passed <= '0;
      issue_index  <= '0;
      outstanding  <= '0;
      issued_total <= '0;
      end_valid    <= 1'b0;
    end else begin
      if (issue_finish) begin
        issue_ctx   <= issue_ctx + 1'b1;
        issue_index <= '0;
      end else if (issue) begin
        issue_index <= issue_index + 1'b1;
      end
      issue_passed <= issue_passed + (CTX_W + 1)'(issue_finish) - (CTX_W + 1)'(free_now);
      outstanding <= outstanding + (ROB_W + 1)'(issue) - (ROB_W + 1)'(u_release.rob_free);
      issued_total <= issued_total + COUNT_W'(issue);
      end_valid <= issue_finish;
    end
  end

  always_ff @(posedge clk) begin
    end_ctx <= issue_ctx;
    if (issue_skip) begin
      end_count <= '0;
    end else if (issue_cut) begin
      end_count <= issue_index;
    end else begin
      end_count <= ctx_re_count[issue_ctx];
    end
  end

  // Note the first seq of each context. A context that the issue reaches
  // before its allocation gets it at the allocation.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_first[0] <= '0;
    end else begin
      if (issue_finish && 32'(issue_passed) + 1 != CTX) begin
        ctx_first[issue_ctx+1'b1] <= issued_total + COUNT_W'(issue);
      end
      if (alloc && issue_passed == held_count) begin
        ctx_first[alloc_ctx] <= issued_total;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      ctx_count[alloc_ctx] <= '0;
    end
    if (issue) begin
      ctx_count[issue_ctx] <= issue_index + 1'b1;
    end
  end

  // Note where the issue left each context, as the packer does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_issue_done <= '0;
    end else begin
      if (alloc) begin
        ctx_issue_done[alloc_ctx] <= 1'b0;
      end
      if (end_valid) begin
        ctx_issue_done[end_ctx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (end_valid) begin
      ctx_issued[end_ctx] <= end_count;
    end
  end

  // Mark the entry at the read pointer written only once it has been issued
  assign unread = issued_total - reads_total;
  assign entry_ready = entry_written && unread != '0;

  // Count the drain's reads, takes and beats of the group at the drain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_total       <= '0;
      group_reads       <= '0;
      group_takes       <= '0;
      group_bytes_taken <= '0;
      group_beats       <= '0;
      out_beats         <= '0;
      read_before       <= 1'b0;
    end else begin
      reads_total <= reads_total + COUNT_W'(drain_read);
      read_before <= drain_read;
      if (drain_start) begin
        group_reads       <= '0;
        group_takes       <= '0;
        group_bytes_taken <= '0;
        group_beats       <= '0;
      end else begin
        group_reads <= group_reads + RE_COUNT_W'(drain_read);
        group_takes <= group_takes + RE_COUNT_W'(drain_take);
        if (drain_take) begin
          group_bytes_taken <= group_bytes_taken + BYTES_W'(ctx_re_bytes[drain_ctx]);
        end
        group_beats <= group_beats + BEATS_W'(drain_data);
      end
      if (u_drain.fifo_pop) begin
        out_beats <= u_llr.tuser[0] ? '0 : out_beats + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drain_status) begin
      ctx_beats[drain_ctx] <= group_beats;
    end
  end

  // Every read is the group's next RE in issue order, at the seq that the
  // issue gave it, and one that was issued
  logic read_ok;

  assign read_ok = !drain_read ||
      unread != '0 && read_seq == ROB_W'(reads_total) &&
      reads_total == ctx_first[drain_ctx] + COUNT_W'(group_reads) &&
      group_reads < ctx_count[drain_ctx];

  a_read_order :
  assert property (@(posedge clk) !rst_n || read_ok);

  // A group closes after exactly its REs were read, or the REs issued to it if aborted
  logic reads_ok;

  assign reads_ok = !drain_status ||
      group_reads == (drain_zero ? '0 : drain_cut ? ctx_issued[drain_ctx] :
      ctx_re_count[drain_ctx]);

  a_group_reads :
  assert property (@(posedge clk) !rst_n || reads_ok);

  // Unless cut, it closes after every RE was taken and all its bytes went out in beats
  logic takes_ok;

  assign takes_ok = !drain_status || drain_cut ||
      group_takes == ctx_re_count[drain_ctx] &&
      32'(group_bytes_taken) == 32'(ctx_re_count[drain_ctx]) * 32'(ctx_re_bytes[drain_ctx]) &&
      32'(group_beats) * BEAT_BYTES >= 32'(group_bytes_taken) &&
      32'(group_beats) * BEAT_BYTES < 32'(group_bytes_taken) + BEAT_BYTES;

  a_group_takes :
  assert property (@(posedge clk) !rst_n || takes_ok);

  // Every data beat of a group leaves before its status beat, and none is
  // lost unless the group is ABORTED
  logic out_ok;

  assign out_ok = !free_now ||
      (u_drain.sent_code == GRP_ABORTED ? out_beats <= ctx_beats[free_ctx] :
      out_beats == ctx_beats[free_ctx]);

  a_group_out :
  assert property (@(posedge clk) !rst_n || out_ok);

  // Tie the issue's walk, the drain's walk and the output FIFO to the counts
  // above, so that the induction closes
  logic lemma_window;
  logic lemma_issue;
  logic lemma_context;
  logic lemma_drain;
  logic lemma_queue;

  always_comb begin
    logic      [           1:0] queued_status;
    logic      [     CTX_W-1:0] offset;
    logic      [     CTX_W-1:0] next_ctx;
    logic      [   COUNT_W-1:0] next_first;
    logic                       started;
    logic      [RE_COUNT_W-1:0] fetched;
    logic      [           1:0] drain_queued;
    logic      [   BEATS_W-1:0] drain_out;
    logic                       head_status;
    logic                       tail_status;
    grp_code_e                  head_code;
    grp_code_e                  tail_code;

    head_status = u_drain.fifo[u_drain.fifo_read_ptr].status;
    tail_status = u_drain.fifo[!u_drain.fifo_read_ptr].status;
    head_code = grp_code_e'(u_drain.fifo[u_drain.fifo_read_ptr].data[3:0]);
    tail_code = grp_code_e'(u_drain.fifo[!u_drain.fifo_read_ptr].data[3:0]);
    queued_status = '0;
    if (u_drain.fifo_count != '0) begin
      queued_status += 2'(head_status);
    end
    if (u_drain.fifo_count == 2'd2) begin
      queued_status += 2'(tail_status);
    end

    // Held contexts and the output FIFO
    lemma_window = 32'(u_drain.fifo_count) <= 2;
    lemma_window &= u_drain.fifo_write_ptr == (u_drain.fifo_read_ptr ^ u_drain.fifo_count[0]);
    lemma_window &= CTX_W'(drain_ctx - free_ctx) == CTX_W'(queued_status);
    lemma_window &= 32'(held_count) <= CTX;
    lemma_window &= alloc_ctx == free_ctx + CTX_W'(held_count);
    lemma_window &= (CTX_W + 1)'(queued_status) + (CTX_W + 1)'(u_drain.group_active) <= held_count;

    // Issue walk
    lemma_issue = 1'b1;
    lemma_issue &= issue_passed <= held_count;
    lemma_issue &= issue_ctx == free_ctx + CTX_W'(issue_passed);
    lemma_issue &= (CTX_W + 1)'(queued_status) <= issue_passed;
    lemma_issue &= 32'(outstanding) <= ROB_DEPTH;
    lemma_issue &= 32'(unread) <= ROB_DEPTH;
    lemma_issue &= outstanding == (ROB_W + 1)'(unread) + (ROB_W + 1)'(u_release.rob_free);
    lemma_issue &= u_release.rob_free == read_before;
    lemma_issue &= u_drain.drain_seq == ROB_W'(reads_total);
    if (issue_held) begin
      lemma_issue &= ctx_first[issue_ctx] + COUNT_W'(issue_index) == issued_total;
      lemma_issue &= ctx_count[issue_ctx] == issue_index;
      lemma_issue &= issue_index < ctx_re_count[issue_ctx];
      lemma_issue &= !ctx_malformed[issue_ctx] || issue_index == '0;
      lemma_issue &= !ctx_issue_done[issue_ctx];
      lemma_issue &= !end_valid || end_ctx != issue_ctx;
    end else begin
      lemma_issue &= issue_index == '0;
    end
    if (end_valid) begin
      lemma_issue &= issue_passed != '0 && end_ctx == issue_ctx - 1'b1;
      lemma_issue &= end_count == (ctx_malformed[end_ctx] ? '0 : ctx_count[end_ctx]);
    end

    // Contexts behind and ahead of the issue
    lemma_context = 1'b1;
    for (int context_index = 0; context_index < CTX; context_index++) begin
      offset   = CTX_W'(context_index) - free_ctx;
      next_ctx = CTX_W'(context_index) + 1'b1;
      if ((CTX_W + 1)'(offset) < held_count) begin
        lemma_context &= ctx_re_count[context_index] != '0 &&
            32'(ctx_re_count[context_index]) <= MAX_GROUP_RES;
        lemma_context &= ctx_re_bytes[context_index] != '0 &&
            32'(ctx_re_bytes[context_index]) <= RE_BYTES;
      end
      if ((CTX_W + 1)'(offset) < issue_passed) begin
        next_first = ((CTX_W + 1)'(offset) + 1 < issue_passed || issue_held) ?
            ctx_first[next_ctx] : issued_total;
        lemma_context &= next_first == ctx_first[context_index] + COUNT_W'(ctx_count[context_index]);
        lemma_context &= ctx_count[context_index] <= ctx_re_count[context_index];
        lemma_context &= !ctx_malformed[context_index] || ctx_count[context_index] == '0;
        lemma_context &= ctx_malformed[context_index] || ctx_aborted[context_index] ||
            ctx_count[context_index] == ctx_re_count[context_index];
        lemma_context &= ctx_issue_done[context_index] ||
            end_valid && end_ctx == CTX_W'(context_index);
        if (ctx_issue_done[context_index]) begin
          lemma_context &= ctx_issued[context_index] ==
              (ctx_malformed[context_index] ? '0 : ctx_count[context_index]);
        end
      end else if ((CTX_W + 1)'(offset) < held_count && (CTX_W + 1)'(offset) != issue_passed) begin
        lemma_context &= ctx_count[context_index] == '0;
        lemma_context &= !ctx_issue_done[context_index];
      end
    end

    // Group at the drain
    lemma_drain = 1'b1;
    fetched = ctx_re_count[drain_ctx] - u_drain.fetch_left;
    started = (CTX_W + 1)'(queued_status) < issue_passed || issue_held;
    drain_queued = '0;
    if (u_drain.fifo_count == 2'd1) begin
      drain_queued = head_status ? 2'd0 : 2'd1;
    end else if (u_drain.fifo_count == 2'd2) begin
      drain_queued = tail_status ? 2'd0 : head_status ? 2'd1 : 2'd2;
    end
    drain_out = (queued_status == '0) ? out_beats : '0;
    if (u_drain.group_active) begin
      lemma_drain &= started;
      lemma_drain &= u_drain.group_zero == ctx_malformed[drain_ctx];
      lemma_drain &= u_drain.group_bytes == ctx_re_bytes[drain_ctx];
      lemma_drain &= u_drain.fetch_left <= u_drain.append_left;
      lemma_drain &= u_drain.append_left <= ctx_re_count[drain_ctx];
      lemma_drain &= fetched == group_takes + RE_COUNT_W'(u_drain.fetch_flight) +
          RE_COUNT_W'(u_drain.pending_valid);
      lemma_drain &= group_takes == ctx_re_count[drain_ctx] - u_drain.append_left;
      lemma_drain &= !(u_drain.fetch_flight && u_drain.pending_valid);
      lemma_drain &= !u_drain.fetch_flight || u_drain.flight_zero == u_drain.group_zero;
      lemma_drain &= !u_drain.pending_valid || u_drain.pending_zero == u_drain.group_zero;
      lemma_drain &= read_enable == (u_drain.fetch_flight && !u_drain.flight_zero);
      lemma_drain &= 32'(group_bytes_taken) == 32'(group_takes) * 32'(ctx_re_bytes[drain_ctx]);
      lemma_drain &= 32'(u_drain.acc_fill) < BEAT_BYTES + 32'(ctx_re_bytes[drain_ctx]);
      if (u_drain.group_zero) begin
        lemma_drain &= group_reads == '0;
      end else begin
        lemma_drain &= group_reads + RE_COUNT_W'(read_enable) == fetched;
        lemma_drain &= fetched <= ctx_count[drain_ctx];
      end
      lemma_drain &= reads_total == ctx_first[drain_ctx] + COUNT_W'(group_reads);
      lemma_drain &= 32'(u_drain.acc_fill) + BEAT_BYTES * 32'(group_beats) <
          32'(group_bytes_taken) + BEAT_BYTES;
      lemma_drain &= 32'(drain_out) + 32'(drain_queued) <= 32'(group_beats);
      if (!ctx_aborted[drain_ctx]) begin
        lemma_drain &= 32'(u_drain.acc_fill) + BEAT_BYTES * 32'(group_beats) ==
            32'(group_bytes_taken) ||
            u_drain.append_left == '0 && u_drain.acc_fill == '0 &&
            BEAT_BYTES * 32'(group_beats) > 32'(group_bytes_taken);
        lemma_drain &= 32'(drain_out) + 32'(drain_queued) == 32'(group_beats);
      end
    end else begin
      lemma_drain &= !u_drain.fetch_flight && !u_drain.pending_valid && !read_enable;
      lemma_drain &= u_drain.acc_fill == '0;
      lemma_drain &= drain_queued == '0 && drain_out == '0;
      if (held(drain_ctx, free_ctx, held_count)) begin
        lemma_drain &= !started || reads_total == ctx_first[drain_ctx];
      end else begin
        lemma_drain &= reads_total == issued_total;
      end
    end

    // Status beats queued, with every data beat of their groups ahead of them
    lemma_queue = 1'b1;
    if (u_drain.fifo_count != '0 && head_status) begin
      lemma_queue &= out_beats <= ctx_beats[free_ctx];
      lemma_queue &= head_code == GRP_ABORTED || out_beats == ctx_beats[free_ctx];
    end
    if (u_drain.fifo_count == 2'd2 && !head_status && tail_status) begin
      lemma_queue &= 32'(out_beats) + 1 <= 32'(ctx_beats[free_ctx]);
      lemma_queue &= tail_code == GRP_ABORTED || 32'(out_beats) + 1 == 32'(ctx_beats[free_ctx]);
    end
    if (u_drain.fifo_count == 2'd2 && head_status && tail_status) begin
      lemma_queue &= tail_code == GRP_ABORTED || ctx_beats[free_ctx+1'b1] == '0;
    end
  end

  a_lemma_window :
  assert property (@(posedge clk) !rst_n || lemma_window);

  a_lemma_issue :
  assert property (@(posedge clk) !rst_n || lemma_issue);

  a_lemma_context :
  assert property (@(posedge clk) !rst_n || lemma_context);

  a_lemma_drain :
  assert property (@(posedge clk) !rst_n || lemma_drain);

  a_lemma_queue :
  assert property (@(posedge clk) !rst_n || lemma_queue);

  // Reach an aborted group with REs dropped, and a group out with two data beats
  c_abort_drop :
  cover property (@(posedge clk) rst_n && drain_status && drain_cut && group_reads != '0);

  c_group_out :
  cover property (@(posedge clk) rst_n && free_now && u_drain.sent_code == GRP_OK &&
                  out_beats >= 2);

endmodule
