// DMA write engine formal harness

module pmd_dma_write_props
  import pmd_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       start_valid,
    input logic                       start_ready,
    input desc_t                      start_desc,
    input logic      [    SLOT_W-1:0] start_slot,
    input logic                       start_placeholder,
    input logic                       llr_tvalid,
    input logic      [    AXIS_W-1:0] llr_tdata,
    input logic                       llr_tlast,
    input llr_user_t                  llr_tuser,
    input logic      [           3:0] status_code,
    input logic                       status_job_last,
    input logic                       status_kbest,
    input logic      [RE_COUNT_W-1:0] status_re_count,
    input logic                       awready,
    input logic                       wready,
    input logic                       bvalid,
    input logic      [           1:0] bresp
);

  localparam int unsigned COUNT_W = 5;

  logic first_cycle;

  pmd_job_if u_job (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_axis_if #(
      .DATA_W(AXIS_W),
      .USER_W(LLR_USER_W)
  ) u_llr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_status_if u_group_status (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_status_if u_retired (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_fault_if u_fault (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_axi_if u_axi (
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
  assign u_job.abort_valid    = 1'b0;
  assign u_job.abort_slot     = '0;
  assign u_job.done_valid     = 1'b0;
  assign u_job.done_slot      = '0;
  assign u_job.done_cut       = 1'b0;
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_pending_id
    assign u_job.pending_id[slot] = '0;
  end

  assign u_llr.tvalid  = llr_tvalid;
  assign u_llr.tdata   = llr_tdata;
  assign u_llr.tlast   = llr_tlast;
  assign u_llr.tuser   = llr_tuser;

  assign u_axi.awready = awready;
  assign u_axi.wready  = wready;
  assign u_axi.bvalid  = bvalid;
  assign u_axi.bresp   = bresp;
  assign u_axi.bid     = AXI_ID_WRITE;

  pmd_dma_write u_write (
      .clk         (clk),
      .rst_n       (rst_n),
      .axi         (u_axi.write_master),
      .job         (u_job.monitor),
      .llr         (u_llr.sink),
      .group_status(u_group_status.sink),
      .retired     (u_retired.source),
      .fault       (u_fault.source)
  );

  // Report each status beat in the next cycle, as the core does
  logic              status_take;
  logic              status_pulse;
  logic [SLOT_W-1:0] status_pulse_slot;

  assign status_take = llr_tvalid && u_llr.tready && llr_tuser.status;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_pulse <= 1'b0;
    end else begin
      status_pulse <= status_take;
    end
    status_pulse_slot <= llr_tuser.slot;
  end

  assign u_group_status.valid    = status_pulse;
  assign u_group_status.slot     = status_pulse_slot;
  assign u_group_status.code     = grp_code_e'(status_code);
  assign u_group_status.job_last = status_job_last;
  assign u_group_status.kbest    = status_kbest;
  assign u_group_status.re_count = status_re_count;
  assign u_group_status.pending  = '0;

  // Start in reset, and let reset come again at any cycle
  initial first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  r_reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  // Hold an offered beat until it is taken
  logic                   held;
  logic      [AXIS_W-1:0] held_data;
  logic                   held_last;
  llr_user_t              held_user;

  always_ff @(posedge clk) begin
    held      <= rst_n && llr_tvalid && !u_llr.tready;
    held_data <= llr_tdata;
    held_last <= llr_tlast;
    held_user <= llr_tuser;
  end

  r_llr_held :
  assume property (@(posedge clk) !held ||
                   llr_tvalid && llr_tdata == held_data && llr_tlast == held_last &&
                   llr_tuser == held_user);

  // Keep the slot and group index of a group until its status beat
  logic                   in_group;
  logic [     SLOT_W-1:0] group_slot;
  logic [GROUP_IDX_W-1:0] group_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_group <= 1'b0;
    end else if (llr_tvalid && u_llr.tready) begin
      in_group <= !llr_tuser.status;
    end
    if (llr_tvalid && u_llr.tready && !in_group) begin
      group_slot  <= llr_tuser.slot;
      group_index <= llr_tuser.group_index;
    end
  end

  r_llr_group :
  assume property (@(posedge clk) !(llr_tvalid && in_group) ||
                   llr_tuser.slot == group_slot && llr_tuser.group_index == group_index);

  // Send LLR beats only for slots started since reset, with LLR buffers on a beat
  logic [SLOTS-1:0] slot_started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_started <= '0;
    end else if (start_valid && start_ready && !start_placeholder) begin
      slot_started[start_slot] <= 1'b1;
    end
  end

  r_llr_started :
  assume property (@(posedge clk) !llr_tvalid || slot_started[llr_tuser.slot]);

  r_llr_aligned :
  assume property (@(posedge clk) !(start_valid && start_ready) || start_desc.llr_addr[3:0] == '0);

  // Answer only bursts whose address and last beat were both taken
  logic [COUNT_W-1:0] aw_count;
  logic [COUNT_W-1:0] wlast_count;
  logic [COUNT_W-1:0] b_count;
  logic               aw_complete;
  logic               w_complete;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count    <= '0;
      wlast_count <= '0;
      b_count     <= '0;
    end else begin
      aw_count    <= aw_count + COUNT_W'(u_axi.awvalid && awready);
      wlast_count <= wlast_count + COUNT_W'(u_axi.wvalid && wready && u_axi.wlast);
      b_count     <= b_count + COUNT_W'(bvalid && u_axi.bready);
    end
  end

  assign aw_complete = aw_count != b_count;
  assign w_complete  = wlast_count != b_count;

  r_b_legal :
  assume property (@(posedge clk) !bvalid || rst_n && aw_complete && w_complete);

  // Tie the checker's group queue to the tracker's entries. These lemmas make
  // the checker's properties inductive and are proved with them.
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned ORDER_W = 3;

  logic entry_ok;
  logic order_ok;

  always_comb begin
    logic [GROUP_W-1:0] entry;
    logic [ORDER_W-1:0] position;
    logic [GROUP_W:0] live;
    logic [GROUP_W:0] taken;
    logic [GROUP_W:0] pulsed;
    logic [GROUP_W-1:0] first;
    logic retiring;
    live = '0;
    taken = '0;
    pulsed = '0;
    retiring = u_retired.valid;
    first = u_write.u_track.retire_pointer - GROUP_W'(retiring);
    entry_ok = u_write.u_dma_write_checker.reset_seen;
    for (int k = 0; k < GROUPS; k++) begin
      live += (GROUP_W + 1)'(u_write.u_track.valid[k]);
      taken += (GROUP_W + 1)'(u_write.u_track.valid[k] && u_write.u_track.accepted[k]);
      pulsed += (GROUP_W + 1)'(u_write.u_track.valid[k] && u_write.u_track.status_seen[k]);
    end
    entry_ok &= u_write.u_track.alloc_pointer == GROUP_W'(u_write.u_track.retire_pointer + live);
    entry_ok &= !(retiring && u_write.u_track.valid[first]);
    entry_ok &= u_write.u_dma_write_checker.order_count == (ORDER_W + 1)'(live + retiring);
    entry_ok &= u_write.u_dma_write_checker.taken_count == (ORDER_W + 1)'(taken + retiring);
    entry_ok &= u_write.u_dma_write_checker.pulsed_count == (ORDER_W + 1)'(pulsed + retiring);
    entry_ok &= u_write.u_dma_write_checker.status_take_delayed == status_pulse;
    entry_ok &= u_write.u_dma_write_checker.order_tail == ORDER_W'(
        u_write.u_dma_write_checker.order_head + ORDER_W'(live + retiring));
    entry_ok &= u_write.u_dma_write_checker.order_taken == ORDER_W'(
        u_write.u_dma_write_checker.order_head + ORDER_W'(taken + retiring));
    entry_ok &= u_write.u_dma_write_checker.order_pulsed == ORDER_W'(
        u_write.u_dma_write_checker.order_head + ORDER_W'(pulsed + retiring));
    entry_ok &= (GROUP_W + 1)'(taken - pulsed) == (GROUP_W + 1)'(status_pulse);
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [5:0] awaiting;
      awaiting = 6'(retiring && u_retired.slot == SLOT_W'(slot));
      for (int k = 0; k < GROUPS; k++) begin
        awaiting += 6'(u_write.u_track.valid[k] && u_write.u_track.status_seen[k] &&
                       u_write.u_track.entry_slot[k] == SLOT_W'(slot));
      end
      entry_ok &= u_write.u_dma_write_checker.slot_awaiting[slot] == awaiting;
    end
    order_ok = 1'b1;
    for (int k = 0; k < GROUPS + 1; k++) begin
      entry = GROUP_W'(first + GROUP_W'(k));
      position = ORDER_W'(u_write.u_dma_write_checker.order_head + ORDER_W'(k));
      if (k < 32'(live + retiring)) begin
        order_ok &= u_write.u_dma_write_checker.order_entry[position] == entry;
        order_ok &= u_write.u_dma_write_checker.entry_live[entry];
        if (k == 0 && retiring) begin
          order_ok &= u_write.u_dma_write_checker.order_slot[position] == u_retired.slot;
          order_ok &= u_write.u_dma_write_checker.entry_block_answered[entry];
        end else begin
          order_ok &= u_write.u_track.valid[entry];
          order_ok &= u_write.u_dma_write_checker.entry_formed[entry] ==
              u_write.u_track.formed[entry];
          order_ok &= u_write.u_dma_write_checker.entry_block_answered[entry] ==
              u_write.u_track.block_done[entry];
          order_ok &= u_write.u_dma_write_checker.entry_error[entry] ==
              (u_write.u_track.llr_error[entry] || u_write.u_track.block_error[entry]);
          order_ok &= !u_write.u_dma_write_checker.entry_block_sent[entry] ||
              u_write.u_track.block_issued[entry];
          order_ok &= u_write.u_track.block_done[entry] || !u_write.u_track.block_error[entry];
          order_ok &= !u_write.u_track.block_done[entry] || u_write.u_track.block_issued[entry];
          if (k < 32'(taken + retiring)) begin
            order_ok &= u_write.u_track.accepted[entry];
            order_ok &= u_write.u_dma_write_checker.order_slot[position] ==
                u_write.u_track.entry_slot[entry];
          end else begin
            order_ok &= !u_write.u_track.accepted[entry];
          end
          if (k < 32'(pulsed + retiring)) begin
            order_ok &= u_write.u_track.status_seen[entry];
            order_ok &= u_write.u_dma_write_checker.order_code[position] ==
                u_write.u_track.entry_code[entry];
          end else begin
            order_ok &= !u_write.u_track.status_seen[entry];
          end
          if (k == 32'(pulsed + retiring) && status_pulse) begin
            order_ok &= u_write.u_track.accept_delayed_entry == entry;
            order_ok &= status_pulse_slot == u_write.u_track.entry_slot[entry];
          end
        end
      end else if (k < GROUPS) begin
        order_ok &= !u_write.u_track.valid[entry];
        order_ok &= !u_write.u_dma_write_checker.entry_live[entry];
      end
    end
  end

  a_lemma_entry :
  assert property (@(posedge clk) !rst_n || entry_ok);

  a_lemma_order :
  assert property (@(posedge clk) !rst_n || order_ok);

  // Tie the burst addresses and responses to the checker's burst queue
  localparam int unsigned ISSUED_W = 4;
  localparam int unsigned FIFO_W = $clog2(DMA_WRITES_OUTSTANDING);

  logic burst_ok;

  always_comb begin
    logic [ISSUED_W-1:0] position;
    logic [  FIFO_W-1:0] index;
    logic [  ISSUED_W:0] issued;
    issued = ISSUED_W'(u_write.u_dma_write_checker.issued_tail -
        u_write.u_dma_write_checker.issued_head);
    burst_ok = 32'(issued) == 32'(u_write.u_track.u_issued_queue.count);
    burst_ok &= 32'(issued) == 32'(u_write.u_issue.issued);
    burst_ok &= 32'(issued) + 32'(u_write.u_issue.aw_valid) <= DMA_WRITES_OUTSTANDING;
    burst_ok &= FIFO_W'(u_write.u_track.u_issued_queue.read_index + FIFO_W'(issued)) ==
        u_write.u_track.u_issued_queue.write_index;
    for (int k = 0; k < DMA_WRITES_OUTSTANDING; k++) begin
      position = ISSUED_W'(u_write.u_dma_write_checker.issued_head + ISSUED_W'(k));
      index = FIFO_W'(u_write.u_track.u_issued_queue.read_index + FIFO_W'(k));
      if (k < 32'(issued)) begin
        burst_ok &= u_write.u_dma_write_checker.issued_order[position] ==
            u_write.u_track.u_issued_queue.storage[index];
        burst_ok &= u_write.u_track.valid[u_write.u_dma_write_checker.issued_order[position].entry];
        burst_ok &= !u_write.u_track.block_done[
            u_write.u_dma_write_checker.issued_order[position].entry];
        if (u_write.u_dma_write_checker.issued_order[position].block) begin
          burst_ok &= u_write.u_dma_write_checker.entry_block_sent[
              u_write.u_dma_write_checker.issued_order[position].entry];
        end
      end
    end
    for (int entry = 0; entry < GROUPS; entry++) begin
      logic [5:0] in_flight;
      in_flight = '0;
      for (int k = 0; k < DMA_WRITES_OUTSTANDING; k++) begin
        position = ISSUED_W'(u_write.u_dma_write_checker.issued_head + ISSUED_W'(k));
        in_flight += 6'(k < 32'(issued) &&
                        !u_write.u_dma_write_checker.issued_order[position].block &&
                        u_write.u_dma_write_checker.issued_order[position].entry ==
                        GROUP_W'(entry));
      end
      burst_ok &= u_write.u_dma_write_checker.data_in_flight[entry] == in_flight;
      in_flight = '0;
      for (int k = 0; k < DMA_WRITES_OUTSTANDING; k++) begin
        position = ISSUED_W'(u_write.u_dma_write_checker.issued_head + ISSUED_W'(k));
        in_flight += 6'(k < 32'(issued) &&
                        u_write.u_dma_write_checker.issued_order[position].block &&
                        u_write.u_dma_write_checker.issued_order[position].entry ==
                        GROUP_W'(entry));
      end
      burst_ok &= in_flight == 6'(u_write.u_track.valid[entry] &&
                                  u_write.u_dma_write_checker.entry_block_sent[entry] &&
                                  !u_write.u_track.block_done[entry]);
      if (u_write.u_track.valid[entry] && u_write.u_track.block_issued[entry]) begin
        burst_ok &= u_write.u_track.formed[entry] && u_write.u_track.data_done[entry];
      end
    end
    if (u_write.u_issue.aw_valid && u_write.u_issue.aw_block) begin
      burst_ok &= u_write.u_track.valid[u_write.u_issue.aw_entry] &&
          u_write.u_track.block_issued[u_write.u_issue.aw_entry] &&
          !u_write.u_dma_write_checker.entry_block_sent[u_write.u_issue.aw_entry];
    end
    for (int entry = 0; entry < GROUPS; entry++) begin
      if (u_write.u_track.valid[entry] && u_write.u_track.block_issued[entry] &&
          !u_write.u_dma_write_checker.entry_block_sent[entry]) begin
        burst_ok &= u_write.u_issue.aw_valid && u_write.u_issue.aw_block &&
            u_write.u_issue.aw_entry == GROUP_W'(entry);
      end
      if (u_write.u_track.valid[entry] && u_write.u_track.block_done[entry]) begin
        burst_ok &= u_write.u_dma_write_checker.entry_block_sent[entry];
      end
    end
  end

  a_lemma_burst :
  assert property (@(posedge clk) !rst_n || burst_ok);

  // Tie the LLR bursts still to be answered to the tracker's sequence counts.
  // Bursts leave in group order, so a group's count covers every older group.
  localparam int unsigned QUEUED = 4;
  localparam int unsigned QUEUED_W = $clog2(QUEUED);

  logic sequence_ok;

  function automatic logic [GROUP_W-1:0] age(logic [GROUP_W-1:0] entry);
    return GROUP_W'(entry - u_write.u_track.retire_pointer);
  endfunction

  always_comb begin
    logic [ISSUED_W-1:0] position;
    logic [QUEUED_W-1:0] index;
    logic [GROUP_W-1:0] owner;
    logic [DMA_WRITE_SEQUENCE_W-1:0] owed;
    logic [DMA_WRITE_SEQUENCE_W-1:0] owed_by[GROUPS];
    logic [GROUP_W-1:0] last_age;
    logic [ISSUED_W:0] issued;
    issued = ISSUED_W'(u_write.u_dma_write_checker.issued_tail -
        u_write.u_dma_write_checker.issued_head);
    sequence_ok = 1'b1;
    owed = '0;
    last_age = '0;
    for (int entry = 0; entry < GROUPS; entry++) begin
      owed_by[entry] = '0;
    end

    // Answered in order: the issued queue, the address register, then the burst queue
    for (int k = 0; k < DMA_WRITES_OUTSTANDING; k++) begin
      position = ISSUED_W'(u_write.u_dma_write_checker.issued_head + ISSUED_W'(k));
      owner = u_write.u_dma_write_checker.issued_order[position].entry;
      if (k < 32'(issued) && !u_write.u_dma_write_checker.issued_order[position].block) begin
        sequence_ok &= age(owner) >= last_age && !u_write.u_track.data_done[owner];
        last_age = age(owner);
        sequence_ok &= u_write.u_track.formed[owner] ||
            u_write.u_issue.split_active && owner == u_write.u_issue.split_entry;
        owed += 1'b1;
        for (int entry = 0; entry < GROUPS; entry++) begin
          if (age(GROUP_W'(entry)) >= age(owner)) begin
            owed_by[entry] += 1'b1;
          end
        end
      end
    end
    if (u_write.u_issue.aw_valid && !u_write.u_issue.aw_block) begin
      owner = u_write.u_issue.aw_entry;
      sequence_ok &= u_write.u_track.valid[owner] && !u_write.u_track.data_done[owner] &&
          !u_write.u_track.block_issued[owner] && age(
          owner
      ) >= last_age;
      last_age = age(owner);
      sequence_ok &= u_write.u_track.formed[owner] ||
          u_write.u_issue.split_active && owner == u_write.u_issue.split_entry;
      owed += 1'b1;
      for (int entry = 0; entry < GROUPS; entry++) begin
        if (age(GROUP_W'(entry)) >= age(owner)) begin
          owed_by[entry] += 1'b1;
        end
      end
    end
    for (int k = 0; k < QUEUED; k++) begin
      index = QUEUED_W'(u_write.u_issue.u_burst_queue.read_index + QUEUED_W'(k));
      owner = u_write.u_issue.u_burst_queue.storage[index][65-:GROUP_W];
      if (k < 32'(u_write.u_issue.burst_count)) begin
        sequence_ok &= u_write.u_track.valid[owner] && !u_write.u_track.data_done[owner] &&
            !u_write.u_track.block_issued[owner] && age(
            owner
        ) >= last_age;
        last_age = age(owner);
        sequence_ok &= u_write.u_track.formed[owner] ||
            u_write.u_issue.split_active && owner == u_write.u_issue.split_entry;
        owed += 1'b1;
        for (int entry = 0; entry < GROUPS; entry++) begin
          if (age(GROUP_W'(entry)) >= age(owner)) begin
            owed_by[entry] += 1'b1;
          end
        end
      end
    end
    sequence_ok &= QUEUED_W'(u_write.u_issue.u_burst_queue.read_index +
        QUEUED_W'(u_write.u_issue.burst_count)) == u_write.u_issue.u_burst_queue.write_index;
    sequence_ok &= 32'(u_write.u_issue.burst_count) <= QUEUED;

    // The group being split is the oldest one not yet formed
    if (u_write.u_issue.split_active) begin
      owner = u_write.u_issue.split_entry;
      sequence_ok &= u_write.u_track.valid[owner] && !u_write.u_track.formed[owner] && age(
          owner
      ) >= last_age;
    end
    sequence_ok &= DMA_WRITE_SEQUENCE_W'(u_write.u_issue.formed_count -
        u_write.u_track.responded) == owed;
    for (int entry = 0; entry < GROUPS; entry++) begin
      if (u_write.u_track.valid[entry] && u_write.u_track.formed[entry]) begin
        if (u_write.u_track.data_done[entry]) begin
          sequence_ok &= owed_by[entry] == '0;
        end else begin
          sequence_ok &= DMA_WRITE_SEQUENCE_W'(u_write.u_track.entry_formed[entry] -
              u_write.u_track.responded) == owed_by[entry];
        end
      end else if (u_write.u_track.valid[entry]) begin
        sequence_ok &= !u_write.u_track.data_done[entry] && !u_write.u_track.block_issued[entry];
      end
      if (u_write.u_issue.split_active && u_write.u_track.valid[entry] && age(
              GROUP_W'(entry)
          ) < age(
              u_write.u_issue.split_entry
          )) begin
        sequence_ok &= u_write.u_track.formed[entry];
      end
    end
  end

  a_lemma_sequence :
  assert property (@(posedge clk) !rst_n || sequence_ok);

  // Tie the packer's open and held groups to the newest entry
  logic pack_ok;

  always_comb begin
    logic [GROUP_W-1:0] newest;
    newest  = u_write.u_track.alloc_pointer - 1'b1;
    pack_ok = !(u_write.u_pack.in_group && u_write.u_pack.status_held);
    if (u_write.u_pack.in_group) begin
      pack_ok &= u_write.u_pack.open_entry == newest && u_write.u_track.valid[newest] &&
          !u_write.u_track.closed[newest] && !u_write.u_track.accepted[newest];
      pack_ok &= in_group && group_slot == u_write.u_track.entry_slot[newest];
    end else if (u_write.u_pack.status_held) begin
      pack_ok &= u_write.u_pack.held_entry == newest && u_write.u_track.valid[newest] &&
          u_write.u_track.closed[newest] && !u_write.u_track.accepted[newest];
      pack_ok &= held && held_user.status && held_user.slot == u_write.u_track.entry_slot[newest];
      pack_ok &= !in_group || group_slot == u_write.u_track.entry_slot[newest];
    end else begin
      pack_ok &= !in_group;
    end
    for (int entry = 0; entry < GROUPS; entry++) begin
      if (u_write.u_track.valid[entry] && GROUP_W'(entry) != newest) begin
        pack_ok &= u_write.u_track.closed[entry] && u_write.u_track.accepted[entry];
      end
      if (u_write.u_track.valid[entry] && GROUP_W'(entry) == newest &&
          !u_write.u_pack.in_group && !u_write.u_pack.status_held) begin
        pack_ok &= u_write.u_track.closed[entry] && u_write.u_track.accepted[entry];
      end
    end
  end

  a_lemma_pack :
  assert property (@(posedge clk) !rst_n || pack_ok);

  // Tie the group address pipeline and queue to the entries, in group order
  localparam int unsigned ADDRESS_STAGES = 8;

  logic address_ok;

  always_comb begin
    logic [  GROUP_W:0] live;
    logic [  GROUP_W:0] addressed;
    logic [  GROUP_W:0] finished;
    logic [  GROUP_W:0] staged;
    logic [GROUP_W-1:0] entry;
    logic [GROUP_W-1:0] queued;
    live = '0;
    addressed = '0;
    finished = '0;
    staged = '0;
    address_ok = 1'b1;
    for (int k = 0; k < GROUPS; k++) begin
      live += (GROUP_W + 1)'(u_write.u_track.valid[k]);
      addressed += (GROUP_W + 1)'(u_write.u_track.valid[k] && u_write.u_track.address_ready[k]);
      finished += (GROUP_W + 1)'(u_write.u_track.valid[k] && u_write.u_track.formed[k]);
    end
    for (int k = 0; k < GROUPS; k++) begin
      entry = GROUP_W'(u_write.u_track.retire_pointer + GROUP_W'(k));
      if (k < 32'(live)) begin
        address_ok &= u_write.u_track.address_ready[entry] == (k < 32'(addressed));
        address_ok &= u_write.u_track.formed[entry] == (k < 32'(finished));
      end
    end
    for (int stage = ADDRESS_STAGES - 1; stage >= 0; stage--) begin
      if (u_write.u_pack.address_valid[stage]) begin
        entry = u_write.u_pack.address_entry[stage];
        address_ok &= u_write.u_track.valid[entry] && !u_write.u_track.address_ready[entry];
        address_ok &= entry == GROUP_W'(u_write.u_track.retire_pointer + addressed + staged);
        staged += 1'b1;
      end
    end
    address_ok &= finished <= addressed;
    address_ok &= staged == (GROUP_W + 1)'(live - addressed);
    address_ok &= u_write.u_issue.address_count == ($clog2(GROUPS + 1))'(addressed - finished);
    for (int k = 0; k < GROUPS; k++) begin
      queued = u_write.u_issue.u_address_queue.storage[
          GROUP_W'(u_write.u_issue.u_address_queue.read_index + GROUP_W'(k))][65-:GROUP_W];
      if (k < 32'(addressed - finished)) begin
        address_ok &= queued == GROUP_W'(u_write.u_track.retire_pointer + finished + GROUP_W'(k));
      end
    end
    address_ok &= GROUP_W'(u_write.u_issue.u_address_queue.read_index +
        GROUP_W'(u_write.u_issue.address_count)) == u_write.u_issue.u_address_queue.write_index;
    if (u_write.u_issue.split_active) begin
      address_ok &= addressed != finished &&
          u_write.u_issue.split_entry == GROUP_W'(u_write.u_track.retire_pointer + finished);
    end
  end

  a_lemma_address :
  assert property (@(posedge clk) !rst_n || address_ok);

  // Tie the AXI checker's write bursts to the burst issue: the data path beat
  // by beat, the burst queue within its page and every address on a beat
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_W = $clog2(OUT_DEPTH);
  localparam int unsigned WRITE_W = $clog2(DMA_WRITES_OUTSTANDING);
  localparam int unsigned LENGTH_W = $clog2(AXI_BURST_MAX);
  localparam int unsigned PAGE_BEATS = AXI_BOUNDARY_BYTES / AXI_BEAT_BYTES;

  logic axi_ok;
  logic axi_wlast_ok;
  logic axi_page_ok;
  logic axi_align_ok;

  always_comb begin
    logic [WRITE_W-1:0] burst;
    logic [7:0] beat;
    logic [WRITE_W:0] done;
    logic last;
    logic [LENGTH_W-1:0] length;
    logic [7:0] page_beat;
    axi_ok = u_write.u_dma_aw_checker.reset_seen;
    axi_ok &= 32'(u_write.u_dma_aw_checker.writes) == 32'(u_write.u_issue.issued);
    axi_ok &= 32'(u_write.u_issue.issued) + 32'(u_write.u_issue.aw_valid) <= DMA_WRITES_OUTSTANDING;
    axi_ok &= !(u_write.u_issue.aw_valid && u_write.u_issue.aw_block) ||
        u_write.u_issue.aw_length == '0;
    axi_ok &= OUT_W'(u_write.u_issue.u_out_queue.read_index +
        OUT_W'(u_write.u_issue.out_count)) == u_write.u_issue.u_out_queue.write_index;
    axi_ok &= 32'(u_write.u_issue.out_count) + 32'(u_write.u_issue.stage_valid) <= OUT_DEPTH;
    axi_ok &= WRITE_W'(u_write.u_issue.u_write_queue.read_index +
        WRITE_W'(u_write.u_issue.write_count)) == u_write.u_issue.u_write_queue.write_index;
    axi_ok &= 32'(u_write.u_issue.write_count) <= DMA_WRITES_OUTSTANDING;

    axi_ok &= WRITE_W'(u_write.u_dma_aw_checker.w_head +
        WRITE_W'(u_write.u_dma_aw_checker.w_bursts)) == u_write.u_dma_aw_checker.w_tail;
    axi_ok &= u_write.u_dma_aw_checker.w_bursts <= u_write.u_dma_aw_checker.writes;
    axi_ok &= COUNT_W'(aw_count - b_count) == COUNT_W'(u_write.u_dma_aw_checker.writes);
    axi_ok &= COUNT_W'(aw_count - wlast_count) == COUNT_W'(u_write.u_dma_aw_checker.w_bursts);

    // Beats read ahead carry WLAST where the checker expects it
    axi_wlast_ok = 1'b1;
    burst = u_write.u_dma_aw_checker.w_head;
    beat = u_write.u_dma_aw_checker.w_beat;
    done = '0;
    for (int k = 0; k <= OUT_DEPTH; k++) begin
      if (k < 32'(u_write.u_issue.out_count) ||
          k == 32'(u_write.u_issue.out_count) && u_write.u_issue.stage_valid) begin
        if (k < 32'(u_write.u_issue.out_count)) begin
          last = u_write.u_issue.u_out_queue.storage[
              OUT_W'(u_write.u_issue.u_out_queue.read_index + OUT_W'(k))][0];
        end else begin
          last = u_write.u_issue.stage_last;
        end
        axi_wlast_ok &= last == (beat == u_write.u_dma_aw_checker.w_length[burst]);
        axi_wlast_ok &= beat <= u_write.u_dma_aw_checker.w_length[burst];
        if (last) begin
          burst += 1'b1;
          beat = '0;
          done += 1'b1;
        end else begin
          beat += 1'b1;
        end
      end
    end

    // Bursts still to be read have their lengths in the write queue
    axi_wlast_ok &= 32'(u_write.u_dma_aw_checker.w_bursts) ==
        32'(done) + 32'(u_write.u_issue.write_count);
    if (u_write.u_issue.write_count == '0) begin
      axi_wlast_ok &= beat == '0 && u_write.u_issue.write_beat == '0;
    end else begin
      axi_wlast_ok &= beat == 8'(u_write.u_issue.write_beat);
    end
    for (int k = 0; k < DMA_WRITES_OUTSTANDING; k++) begin
      if (k < 32'(u_write.u_issue.write_count)) begin
        length = u_write.u_issue.u_write_queue.storage[
            WRITE_W'(u_write.u_issue.u_write_queue.read_index + WRITE_W'(k))][AXIS_W+:LENGTH_W];
        axi_wlast_ok &= u_write.u_dma_aw_checker.w_length[WRITE_W'(burst + WRITE_W'(k))] ==
            8'(length);
        if (k == 0) begin
          axi_wlast_ok &= u_write.u_issue.write_beat <= length;
        end
      end
    end

    // Queued data bursts stay within their page
    axi_page_ok = 32'(u_write.u_issue.burst_count) <= 4;
    axi_page_ok &= 2'(u_write.u_issue.u_burst_queue.read_index +
        2'(u_write.u_issue.burst_count)) == u_write.u_issue.u_burst_queue.write_index;
    for (int k = 0; k < 4; k++) begin
      if (k < 32'(u_write.u_issue.burst_count)) begin
        page_beat = 8'(u_write.u_issue.u_burst_queue.storage[
            2'(u_write.u_issue.u_burst_queue.read_index + 2'(k))] >> LENGTH_W);
        length = LENGTH_W'(u_write.u_issue.u_burst_queue.storage[
            2'(u_write.u_issue.u_burst_queue.read_index + 2'(k))]);
        axi_page_ok &= 32'(page_beat) + 32'(length) + 1 <= PAGE_BEATS;
      end
    end

    // Every status block address is on a beat
    axi_align_ok = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_started[slot]) begin
        axi_align_ok &= u_write.u_pack.slot_llr_addr[slot][3:0] == '0;
      end
    end
    if (u_write.u_pack.address_valid[0]) begin
      axi_align_ok &= slot_started[u_write.u_pack.address_slot];
    end
    for (int stage = 1; stage <= 5; stage++) begin
      if (u_write.u_pack.address_valid[stage]) begin
        axi_align_ok &= u_write.u_pack.address_llr[stage][3:0] == '0;
      end
    end
    if (u_write.u_pack.address_valid[5]) begin
      axi_align_ok &= u_write.u_pack.data_low[3:0] == '0;
    end
    if (u_write.u_pack.address_valid[6]) begin
      axi_align_ok &= u_write.u_pack.data_address[6][3:0] == '0;
      axi_align_ok &= u_write.u_pack.block_low[3:0] == '0;
    end
    if (u_write.u_pack.address_valid[7]) begin
      axi_align_ok &= u_write.u_pack.block_address[3:0] == '0;
    end
    for (int entry = 0; entry < GROUPS; entry++) begin
      if (u_write.u_track.valid[entry] && u_write.u_track.address_ready[entry]) begin
        axi_align_ok &= u_write.u_track.entry_block[entry][3:0] == '0;
      end
    end
  end

  a_lemma_axi :
  assert property (@(posedge clk) !rst_n || axi_ok);

  a_lemma_wlast :
  assert property (@(posedge clk) !rst_n || axi_wlast_ok);

  a_lemma_page :
  assert property (@(posedge clk) !rst_n || axi_page_ok);

  a_lemma_align :
  assert property (@(posedge clk) !rst_n || axi_align_ok);

  c_two_groups_retired :
  cover property (@(posedge clk) rst_n && u_retired.valid && u_write.u_track.retire);

  c_llr_error_retired :
  cover property (@(posedge clk) rst_n && u_retired.valid && u_retired.code == GRP_BUS_ERROR &&
                  u_write.u_track.retire);

  // Reach a reset with a group in the engine and a write after it
  logic reset_in_flight;

  initial reset_in_flight = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n && !first_cycle && u_write.u_track.valid != '0) reset_in_flight <= 1'b1;
  end

  c_write_after_reset :
  cover property (@(posedge clk) rst_n && reset_in_flight && u_axi.awvalid && awready);

endmodule
