// Output packer checker

module pmd_pack_checker
  import pmd_pkg::*;
#(
    parameter  int unsigned NT_MAX     = 4,
    parameter  bit          DMA        = 1'b0,
    localparam int unsigned RE_BYTES_W = $clog2(NT_MAX * Q_MAX + 1)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       lmmse_valid,
    input re_tag_t                    lmmse_tag,
    input logic                       kbest_valid,
    input re_tag_t                    kbest_tag,
    input logic                       info_valid,
    input logic      [     CTX_W-1:0] info_ctx,
    input logic                       info_malformed,
    input logic                       info_bus_error,
    input logic                       param_valid,
    input logic      [     CTX_W-1:0] param_ctx,
    input logic                       llr_tvalid,
    input logic                       llr_tready,
    input logic      [    AXIS_W-1:0] llr_tdata,
    input logic                       llr_tlast,
    input llr_user_t                  llr_tuser,
    input logic                       status_valid,
    input grp_code_e                  status_code,
    input logic      [    SLOT_W-1:0] status_slot,
    input logic      [     SLOTS-1:0] status_pending,
    input logic      [     SLOTS-1:0] job_aborted,
    input logic                       ctx_free,
    input logic                       rob_free,
    input logic      [       CTX-1:0] ctx_held,
    input logic      [ ROB_DEPTH-1:0] rob_ready,
    input logic                       rob_write,
    input logic      [     ROB_W-1:0] rob_write_seq,
    input logic      [           1:0] write_grant,
    input logic                       rob_read,
    input logic      [     ROB_W-1:0] rob_read_seq,
    input logic                       read_decision,
    input logic      [     CTX_W-1:0] drain_ctx,
    input logic      [     CTX_W-1:0] free_ctx,
    input logic                       drain_start,
    input logic                       drain_take,
    input logic                       drain_data,
    input logic                       drain_status,
    input logic                       drain_cut,
    input logic                       drain_zero,
    input logic      [RE_COUNT_W-1:0] drain_re_count,
    input logic      [RE_BYTES_W-1:0] drain_re_bytes,
    input logic      [RE_COUNT_W-1:0] drain_issued
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);

  // Shadow of each entry's tag, and of each context's state
  logic      [     CTX_W-1:0] entry_ctx      [ROB_DEPTH];
  logic      [RE_COUNT_W-1:0] entry_re_index [ROB_DEPTH];
  logic      [       CTX-1:0] ctx_malformed;
  logic      [       CTX-1:0] ctx_param_seen;
  logic      [     CTX_W-1:0] alloc_ctx;
  logic      [     CTX_W-1:0] read_ctx;
  logic                       in_group;
  llr_user_t                  group_user;
  logic      [RE_COUNT_W-1:0] reads_in_group;
  logic      [     ROB_W-1:0] next_read_seq;

  // Reads, takes and beats of the group at the drain, and beats sent per group
  localparam int unsigned BEATS_W = 10;
  localparam int unsigned BYTES_W = 13;

  logic    [RE_COUNT_W-1:0] group_reads;
  logic    [RE_COUNT_W-1:0] group_takes;
  logic    [   BYTES_W-1:0] group_bytes;
  logic    [   BEATS_W-1:0] group_beats;
  logic    [   BEATS_W-1:0] sent_beats;
  logic    [   BEATS_W-1:0] ctx_beats   [CTX];

  // Seqs in order per detector, from input to reorder buffer write
  logic    [     ROB_W-1:0] order_seq   [  2] [QUEUE_DEPTH];
  logic    [   QUEUE_W-1:0] order_head  [  2];
  logic    [   QUEUE_W-1:0] order_tail  [  2];
  logic                     source_valid[  2];
  re_tag_t                  source_tag  [  2];

  assign source_valid[0] = lmmse_valid;
  assign source_valid[1] = kbest_valid;
  assign source_tag[0]   = lmmse_tag;
  assign source_tag[1]   = kbest_tag;

  always_ff @(posedge clk) begin
    for (int source = 0; source < 2; source++) begin
      if (source_valid[source]) begin
        entry_ctx[source_tag[source].seq]      <= source_tag[source].ctx;
        entry_re_index[source_tag[source].seq] <= source_tag[source].re_index;
        order_seq[source][order_tail[source]]  <= source_tag[source].seq;
      end
    end
    if (info_valid) begin
      ctx_malformed[info_ctx] <= info_malformed;
    end
    if (llr_tvalid && llr_tready) begin
      group_user <= llr_tuser;
    end
    if (drain_status) begin
      ctx_beats[drain_ctx] <= group_beats;
    end
  end

  // Count each group from the drain's start, and its data beats sent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_reads <= '0;
      group_takes <= '0;
      group_bytes <= '0;
      group_beats <= '0;
      sent_beats  <= '0;
    end else begin
      if (drain_start) begin
        group_reads <= '0;
        group_takes <= '0;
        group_bytes <= '0;
        group_beats <= '0;
      end else begin
        group_reads <= group_reads + RE_COUNT_W'(rob_read);
        group_takes <= group_takes + RE_COUNT_W'(drain_take);
        group_bytes <= group_bytes + (drain_take ? BYTES_W'(drain_re_bytes) : '0);
        group_beats <= group_beats + BEATS_W'(drain_data);
      end
      if (llr_tvalid && llr_tready) begin
        sent_beats <= llr_tuser.status ? '0 : sent_beats + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_param_seen <= '0;
      alloc_ctx      <= '0;
      read_ctx       <= '0;
      reads_in_group <= '0;
      next_read_seq  <= '0;
      in_group       <= 1'b0;
      for (int source = 0; source < 2; source++) begin
        order_head[source] <= '0;
        order_tail[source] <= '0;
      end
    end else begin
      if (info_valid) begin
        ctx_param_seen[info_ctx] <= 1'b0;
        alloc_ctx <= alloc_ctx + 1'b1;
      end
      if (param_valid) begin
        ctx_param_seen[param_ctx] <= 1'b1;
      end
      if (llr_tvalid && llr_tready) begin
        in_group <= !llr_tuser.status;
      end
      if (rob_read) begin
        next_read_seq  <= rob_read_seq + 1'b1;
        read_ctx       <= drain_ctx;
        reads_in_group <= (drain_ctx == read_ctx) ? reads_in_group + 1'b1 : RE_COUNT_W'(1);
      end
      for (int source = 0; source < 2; source++) begin
        if (source_valid[source]) begin
          order_tail[source] <= order_tail[source] + 1'b1;
        end
        if (write_grant[source]) begin
          order_head[source] <= order_head[source] + 1'b1;
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  // A look-back that can reach a reset edge takes rst_n as well. The values sampled there
  // are those from before the reset, and the disable does not cover the cycle after it.
  default disable iff (!rst_n);

  // Stream master rules
  a_tvalid_known :
  assert property (!$isunknown(llr_tvalid))
  else $error("llr tvalid unknown");

  // Held low in reset where the stream is the block's port, not towards the DMA
  if (!DMA) begin : g_port_reset
    a_tvalid_low_in_reset :
    assert property (disable iff (1'b0) !rst_n |-> !llr_tvalid)
    else $error("llr tvalid high during reset");
  end

  a_beat_held :
  assert property (llr_tvalid && !llr_tready |=> llr_tvalid && $stable(
      llr_tdata
  ) && $stable(
      llr_tlast
  ) && $stable(
      llr_tuser
  ))
  else $error("llr beat changed while stalled");

  a_last_on_status :
  assert property (llr_tvalid |-> llr_tlast == llr_tuser.status)
  else $error("tlast and the status marker differ");

  // Sideband names the group of every beat, and is zero without a DMA
  if (DMA) begin : g_sideband
    a_sideband_index :
    assert property (llr_tvalid && llr_tuser.status |-> llr_tuser.group_index == llr_tdata[39:24])
    else
      $error(
          "status beat of group %0d marked as group %0d", llr_tdata[39:24], llr_tuser.group_index
      );

    a_sideband_steady :
    assert property (llr_tvalid && in_group |->
        llr_tuser.slot == group_user.slot && llr_tuser.group_index == group_user.group_index)
    else $error("sideband changed inside a group");

    a_status_slot :
    assert property ($past(rst_n) && status_valid |-> status_slot == $past(llr_tuser.slot))
    else
      $error(
          "status pulse for slot %0d after a beat of slot %0d", status_slot, $past(llr_tuser.slot)
      );
  end else begin : g_no_sideband
    a_sideband_zero :
    assert property (llr_tvalid |-> llr_tuser.slot == '0 && llr_tuser.group_index == '0)
    else $error("sideband set without a DMA");

    a_no_bus_error_status :
    assert property (status_valid |-> status_code != GRP_BUS_ERROR)
    else $error("BUS_ERROR status without a DMA");
  end

  a_nothing_pending :
  assert property (status_pending == '0)
  else $error("packer reports pending status");

  a_bus_error_malformed :
  assert property (info_valid && info_bus_error |-> info_malformed)
  else $error("read error group %0d not zeroed", info_ctx);

  // Status, context and credit returns
  a_status_with_free :
  assert property (status_valid == ctx_free)
  else $error("status pulse and context release differ");

  a_status_code :
  assert property (status_valid |-> status_code inside {GRP_OK, GRP_MALFORMED, GRP_ABORTED,
      GRP_BUS_ERROR})
  else $error("status code %0d from the packer", status_code);

  // ABORTED only for aborted jobs, and with nothing but its identity
  a_aborted_of_aborted_job :
  assert property (status_valid && status_code == GRP_ABORTED |-> job_aborted[status_slot])
  else $error("ABORTED status for slot %0d, whose job was not aborted", status_slot);

  a_failed_beat_empty :
  assert property (llr_tvalid && llr_tuser.status && llr_tdata[3:0] != 4'(GRP_OK) |->
      llr_tdata[15:4] == '0 && llr_tdata[63:40] == '0)
  else $error("status beat with code %0d carries flags or counts", llr_tdata[3:0]);

  a_status_after_beat :
  assert property (status_valid |-> $past(rst_n && llr_tvalid && llr_tready && llr_tuser.status))
  else $error("status pulse without a status beat");

  a_rob_free_after_read :
  assert property (rob_free == $past(rst_n && rob_read))
  else $error("reorder buffer credit does not follow a drained entry");

  // Contexts allocated in order, never while held
  a_alloc_in_order :
  assert property (info_valid |-> info_ctx == alloc_ctx && !ctx_held[info_ctx])
  else $error("context %0d allocated out of order or while held", info_ctx);

  a_param_of_held_group :
  assert property (param_valid |-> ctx_held[param_ctx] && !ctx_malformed[param_ctx])
  else $error("parameters for context %0d that is free or malformed", param_ctx);

  // REs only for ready groups, one per layer walk per detector
  a_lmmse_group_ready :
  assert property (lmmse_valid |-> ctx_held[lmmse_tag.ctx] && ctx_param_seen[lmmse_tag.ctx])
  else $error("LMMSE RE for context %0d without parameters", lmmse_tag.ctx);

  a_kbest_group_ready :
  assert property (kbest_valid |-> ctx_held[kbest_tag.ctx] && ctx_param_seen[kbest_tag.ctx])
  else $error("K-best RE for context %0d without parameters", kbest_tag.ctx);

  a_lmmse_spacing :
  assert property (lmmse_valid |=> !lmmse_valid [* NT_MAX - 1])
  else $error("LMMSE REs closer than %0d cycles", NT_MAX);

  a_kbest_spacing :
  assert property (kbest_valid |=> !kbest_valid [* NT_MAX - 1])
  else $error("K-best REs closer than %0d cycles", NT_MAX);

  // Every converted RE reaches the reorder buffer, in order
  a_lmmse_write_order :
  assert property (write_grant[0] |-> rob_write_seq == order_seq[0][order_head[0]])
  else $error("LMMSE entry %0d written out of order", rob_write_seq);

  a_kbest_write_order :
  assert property (write_grant[1] |-> rob_write_seq == order_seq[1][order_head[1]])
  else $error("K-best entry %0d written out of order", rob_write_seq);

  a_no_overwrite :
  assert property (rob_write |-> !rob_ready[rob_write_seq])
  else $error("reorder buffer entry %0d overwritten before its drain", rob_write_seq);

  // Entries drain in sequence and belong to the group at the drain
  a_read_ready :
  assert property (rob_read |-> rob_ready[rob_read_seq])
  else $error("reorder buffer entry %0d read before it was written", rob_read_seq);

  a_read_in_sequence :
  assert property (rob_read |-> rob_read_seq == next_read_seq)
  else $error("reorder buffer entry %0d read, expected %0d", rob_read_seq, next_read_seq);

  // Macro read enables from a flop, and no read before the last one is taken
  a_read_registered :
  assert property (rob_read == $past(rst_n && read_decision))
  else $error("reorder buffer read without a registered decision");

  a_read_spacing :
  assert property (rob_read |=> !rob_read)
  else $error("reorder buffer read in two adjacent cycles");

  a_read_group :
  assert property (rob_read |-> entry_ctx[rob_read_seq] == drain_ctx)
  else
    $error(
        "entry %0d of context %0d drained for context %0d",
        rob_read_seq,
        entry_ctx[rob_read_seq],
        drain_ctx
    );

  a_read_index :
  assert property (rob_read |-> entry_re_index[rob_read_seq] ==
      ((drain_ctx == read_ctx) ? reads_in_group : RE_COUNT_W'(0)))
  else
    $error(
        "entry %0d holds RE %0d of its group out of order",
        rob_read_seq,
        entry_re_index[rob_read_seq]
    );

  // Each group closes after exactly its REs were read, or the REs issued to it
  // if it is cut, and otherwise once every RE was taken and sent in full beats
  a_group_reads :
  assert property (drain_status |->
      group_reads == (drain_zero ? '0 : drain_cut ? drain_issued : drain_re_count))
  else $error("context %0d closed after %0d reorder buffer reads", drain_ctx, group_reads);

  a_group_takes :
  assert property (drain_status && !drain_cut |-> group_takes == drain_re_count)
  else $error("context %0d closed after %0d of its REs", drain_ctx, group_takes);

  a_group_beats :
  assert property (drain_status && !drain_cut |->
      32'(group_bytes) == 32'(drain_re_count) * 32'(drain_re_bytes) &&
      32'(group_beats) * LLRS_PER_BEAT >= 32'(group_bytes) &&
      32'(group_beats) * LLRS_PER_BEAT < 32'(group_bytes) + LLRS_PER_BEAT)
  else
    $error("context %0d closed with %0d beats for %0d bytes", drain_ctx, group_beats, group_bytes);

  // Every data beat of a group leaves before its status beat, and none is lost
  // unless the group is ABORTED
  a_group_sent :
  assert property (llr_tvalid && llr_tready && llr_tuser.status |->
      sent_beats <= ctx_beats[free_ctx] &&
      (llr_tdata[3:0] == 4'(GRP_ABORTED) || sent_beats == ctx_beats[free_ctx]))
  else
    $error(
        "status beat of context %0d after %0d of its %0d data beats",
        free_ctx,
        sent_beats,
        ctx_beats[free_ctx]
    );

  c_stall :
  cover property (llr_tvalid && !llr_tready);

  c_both_detectors_write :
  cover property (write_grant[1] && $past(rst_n && rob_write && !write_grant[1]));

  c_malformed_status :
  cover property (status_valid && status_code == GRP_MALFORMED);

  c_aborted_status :
  cover property (status_valid && status_code == GRP_ABORTED);

  c_bus_error_status :
  cover property (status_valid && status_code == GRP_BUS_ERROR);

endmodule
