// DMA write response tracker

module pmd_dma_write_track
  import pmd_pkg::*;
#(
    parameter  int unsigned GROUPS  = 4,
    localparam int unsigned GROUP_W = $clog2(GROUPS)
) (
    input logic                  clk,
    input logic                  rst_n,
          pmd_dma_group_if.track group,
          pmd_dma_burst_if.track burst,
          pmd_status_if.sink     group_status,
          pmd_status_if.source   retired,
          pmd_fault_if.source    fault
);

  localparam int unsigned ISSUED_COUNT_W = $clog2(DMA_WRITES_OUTSTANDING + 1);

  typedef struct packed {
    logic               block;
    logic [GROUP_W-1:0] entry;
  } issued_t;

  // Entry state, one entry per group from its first beat to its retirement
  logic         [              GROUPS-1:0] valid;
  logic         [              GROUPS-1:0] closed;
  logic         [              GROUPS-1:0] address_ready;
  logic         [              GROUPS-1:0] formed;
  logic         [              GROUPS-1:0] data_done;
  logic         [              GROUPS-1:0] llr_error;
  logic         [              GROUPS-1:0] block_issued;
  logic         [              GROUPS-1:0] block_done;
  logic         [              GROUPS-1:0] block_error;
  logic         [              GROUPS-1:0] fault_sent;
  logic         [              GROUPS-1:0] accepted;
  logic         [              GROUPS-1:0] status_seen;
  logic         [              SLOT_W-1:0] entry_slot           [GROUPS];
  logic         [         GROUP_IDX_W-1:0] entry_index          [GROUPS];
  status_word_t                            entry_word           [GROUPS];
  logic         [          AXI_ADDR_W-1:0] entry_block          [GROUPS];
  logic         [DMA_WRITE_SEQUENCE_W-1:0] entry_formed         [GROUPS];
  grp_code_e                               entry_code           [GROUPS];
  logic                                    entry_job_last       [GROUPS];
  logic                                    entry_kbest          [GROUPS];
  logic         [          RE_COUNT_W-1:0] entry_re_count       [GROUPS];

  // Pointers in group order
  logic         [             GROUP_W-1:0] alloc_pointer;
  logic         [             GROUP_W-1:0] block_pointer;
  logic         [             GROUP_W-1:0] retire_pointer;

  // Responses
  issued_t                                 response_head;
  logic         [      ISSUED_COUNT_W-1:0] issued_count;
  logic         [DMA_WRITE_SEQUENCE_W-1:0] responded;
  logic         [             GROUP_W-1:0] accept_delayed_entry;
  logic                                    retire;
  status_word_t                            block_word;
  grp_code_e                               retire_code;
  logic                                    retire_error;
  logic         [               SLOTS-1:0] awaiting;

  assign group.alloc_ready = !valid[alloc_pointer];
  assign group.alloc_entry = alloc_pointer;
  assign group.block_done  = block_done;

  // Remember each burst whose address was taken, in response order
  pmd_dma_write_fifo #(
      .WIDTH($bits(issued_t)),
      .DEPTH(DMA_WRITES_OUTSTANDING)
  ) u_issued_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (burst.issue_valid),
      .push_data({burst.issue_block, burst.issue_entry}),
      .pop      (burst.response_valid),
      .head     (response_head),
      .count    (issued_count)
  );

  // Request the status block once every LLR burst of the group has its response
  always_comb begin
    block_word = entry_word[block_pointer];
    if (llr_error[block_pointer] && block_word.code != GRP_ABORTED) begin
      block_word.code = GRP_BUS_ERROR;
    end
  end

  assign burst.block_valid = valid[block_pointer] && closed[block_pointer] &&
      data_done[block_pointer] && address_ready[block_pointer] && !block_issued[block_pointer];
  assign burst.block_entry = block_pointer;
  assign burst.block_address = entry_block[block_pointer];
  assign burst.block_word = block_word;

  // Retire the oldest group once its status block is in memory and the core
  // has reported its status
  assign retire = valid[retire_pointer] && block_done[retire_pointer] &&
      status_seen[retire_pointer];
  assign retire_error = llr_error[retire_pointer] || block_error[retire_pointer];
  assign retire_code = (retire_error && entry_code[retire_pointer] != GRP_ABORTED) ?
      GRP_BUS_ERROR : entry_code[retire_pointer];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid          <= '0;
      closed         <= '0;
      address_ready  <= '0;
      formed         <= '0;
      data_done      <= '0;
      llr_error      <= '0;
      block_issued   <= '0;
      block_done     <= '0;
      block_error    <= '0;
      fault_sent     <= '0;
      accepted       <= '0;
      status_seen    <= '0;
      alloc_pointer  <= '0;
      block_pointer  <= '0;
      retire_pointer <= '0;
      responded      <= '0;
      retired.valid  <= 1'b0;
      fault.valid    <= 1'b0;
    end else begin
      retired.valid <= retire;
      fault.valid   <= 1'b0;

      // Mark the groups whose LLR bursts all have their responses. The open
      // below must win, because the entry's old count may still match.
      for (int entry = 0; entry < GROUPS; entry++) begin
        if (formed[entry] && responded == entry_formed[entry]) begin
          data_done[entry] <= 1'b1;
        end
      end

      // Open an entry
      if (group.open_valid) begin
        valid[group.open_entry]         <= 1'b1;
        closed[group.open_entry]        <= 1'b0;
        address_ready[group.open_entry] <= 1'b0;
        formed[group.open_entry]        <= 1'b0;
        data_done[group.open_entry]     <= 1'b0;
        llr_error[group.open_entry]     <= 1'b0;
        block_issued[group.open_entry]  <= 1'b0;
        block_done[group.open_entry]    <= 1'b0;
        block_error[group.open_entry]   <= 1'b0;
        fault_sent[group.open_entry]    <= 1'b0;
        accepted[group.open_entry]      <= 1'b0;
        status_seen[group.open_entry]   <= 1'b0;
        alloc_pointer                   <= alloc_pointer + 1'b1;
      end

      // Record group progress
      if (group.close_valid) begin
        closed[group.close_entry] <= 1'b1;
      end
      if (group.address_valid) begin
        address_ready[group.address_entry] <= 1'b1;
      end
      if (burst.formed_valid) begin
        formed[burst.formed_entry] <= 1'b1;
      end
      if (group.accept_valid) begin
        accepted[group.accept_entry] <= 1'b1;
      end
      if (group_status.valid) begin
        status_seen[accept_delayed_entry] <= 1'b1;
      end
      if (burst.block_ready) begin
        block_issued[block_pointer] <= 1'b1;
        block_pointer               <= block_pointer + 1'b1;
      end

      // Take a write response
      if (burst.response_valid) begin
        if (response_head.block) begin
          block_done[response_head.entry]  <= 1'b1;
          block_error[response_head.entry] <= burst.response_error;
        end else begin
          responded <= responded + 1'b1;
          if (burst.response_error) begin
            llr_error[response_head.entry] <= 1'b1;
          end
        end
        if (burst.response_error && !fault_sent[response_head.entry]) begin
          fault_sent[response_head.entry] <= 1'b1;
          fault.valid                     <= 1'b1;
        end
      end

      // Retire the oldest group
      if (retire) begin
        valid[retire_pointer] <= 1'b0;
        retire_pointer        <= retire_pointer + 1'b1;
      end
    end
  end

  // Entry data
  always_ff @(posedge clk) begin
    if (group.open_valid) begin
      entry_slot[group.open_entry]  <= group.open_slot;
      entry_index[group.open_entry] <= group.open_index;
    end
    if (group.close_valid) begin
      entry_word[group.close_entry] <= status_word_t'(group.close_word);
    end
    if (group.address_valid) begin
      entry_block[group.address_entry] <= group.address_block;
    end
    if (burst.formed_valid) begin
      entry_formed[burst.formed_entry] <= burst.formed_count;
    end
    if (group.accept_valid) begin
      accept_delayed_entry <= group.accept_entry;
    end
    if (group_status.valid) begin
      entry_code[accept_delayed_entry]     <= group_status.code;
      entry_job_last[accept_delayed_entry] <= group_status.job_last;
      entry_kbest[accept_delayed_entry]    <= group_status.kbest;
      entry_re_count[accept_delayed_entry] <= group_status.re_count;
    end
    if (burst.response_valid && burst.response_error && !fault_sent[response_head.entry]) begin
      fault.job_id      <= group.slot_job_id[entry_slot[response_head.entry]];
      fault.group_index <= entry_index[response_head.entry];
    end
    if (retire) begin
      retired.slot     <= entry_slot[retire_pointer];
      retired.code     <= retire_code;
      retired.job_last <= entry_job_last[retire_pointer];
      retired.kbest    <= entry_kbest[retire_pointer] && retire_code == GRP_OK;
      retired.re_count <= entry_re_count[retire_pointer];
    end
  end

  assign fault.code = FAULT_BUS_ERROR;

  // A slot is pending from the core's status pulse through the retire pulse
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      awaiting[slot] = retired.valid && retired.slot == SLOT_W'(slot);
      for (int entry = 0; entry < GROUPS; entry++) begin
        if (valid[entry] && accepted[entry] && entry_slot[entry] == SLOT_W'(slot)) begin
          awaiting[slot] = 1'b1;
        end
      end
    end
  end

  assign retired.pending = awaiting;

  // The burst issuer drops responses with nothing outstanding
  logic unused_issued_count;
  assign unused_issued_count = ^issued_count;

endmodule
