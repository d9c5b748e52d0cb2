// DMA write LLR packer and group addresses

module pmd_dma_write_pack
  import pmd_pkg::*;
#(
    parameter  int unsigned GROUPS       = 4,
    parameter  int unsigned BUFFER_WORDS = 64,
    localparam int unsigned GROUP_W      = $clog2(GROUPS),
    localparam int unsigned POINTER_W    = $clog2(BUFFER_WORDS) + 1
) (
    input logic                    clk,
    input logic                    rst_n,
          pmd_job_if.monitor       job,
          pmd_axis_if.sink         llr,
          pmd_dma_group_if.pack    group,
          pmd_dma_buffer_if.writer buffer
);

  // A group holds at most 48 * 8 * 6 LLR bytes, so its stride is at most 145 words
  localparam int unsigned STRIDE_W = 8;
  localparam int unsigned PRODUCT_W = GROUP_IDX_W + STRIDE_W;
  localparam int unsigned HALF_W = AXI_ADDR_W / 2;
  localparam int unsigned WORD_SHIFT = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned RB_LAYERS_W = 7;
  localparam int unsigned BYTES_W = 12;
  localparam int unsigned SIZE_STAGES = 3;
  localparam int unsigned ADDRESS_STAGES = 5;

  // LLR bytes of one RB and one layer
  function automatic logic [6:0] rb_layer_bytes(mod_e modulation);
    return 7'(RE_PER_RB * bits_per_symbol(modulation));
  endfunction

  // Job table
  logic      [    AXI_ADDR_W-1:0] slot_llr_addr   [         SLOTS];
  logic      [   GROUP_IDX_W-1:0] slot_last_index [         SLOTS];
  logic      [      STRIDE_W-1:0] slot_stride     [         SLOTS];
  logic      [      STRIDE_W-1:0] slot_tail       [         SLOTS];
  logic      [      JOB_ID_W-1:0] slot_job_id     [         SLOTS];

  // Group size pipeline
  logic                           start_take;
  logic      [   SIZE_STAGES-1:0] size_valid;
  logic      [        SLOT_W-1:0] size_slot       [   SIZE_STAGES];
  mod_e                           size_modulation;
  logic      [   RB_LAYERS_W-1:0] size_rb_layers;
  logic      [       BYTES_W-1:0] size_bytes;
  logic      [       BYTES_W-1:0] size_round;
  logic      [      STRIDE_W-1:0] size_words;

  // LLR stream state
  llr_user_t                      user;
  logic                           in_group;
  logic                           status_held;
  logic      [       GROUP_W-1:0] open_entry;
  logic      [       GROUP_W-1:0] held_entry;
  logic      [       GROUP_W-1:0] current_entry;
  logic                           even_valid;
  logic      [        AXIS_W-1:0] even_data;
  logic      [     POINTER_W-1:0] write_pointer;
  logic                           new_group;
  logic                           entry_free;
  logic                           last_group;
  logic                           room;
  logic                           ready;
  logic                           data_take;
  logic                           close;
  logic                           open;
  logic                           accept;
  logic                           write_word;

  // Group address pipeline
  logic      [ADDRESS_STAGES-1:0] address_valid;
  logic      [       GROUP_W-1:0] address_entry   [ADDRESS_STAGES];
  logic      [        SLOT_W-1:0] address_slot;
  logic      [   GROUP_IDX_W-1:0] address_index;
  logic      [     PRODUCT_W-1:0] address_product;
  logic      [      STRIDE_W-1:0] address_tail    [           2:1];
  logic      [        HALF_W-1:0] address_llr_low;
  logic      [        HALF_W-1:0] address_llr_high[           2:1];
  logic      [          HALF_W:0] data_low;
  logic      [    AXI_ADDR_W-1:0] data_address    [           4:3];
  logic      [          HALF_W:0] block_low;
  logic      [    AXI_ADDR_W-1:0] block_address;

  // Capture the job at its start
  assign start_take = job.start_valid && job.start_ready && !job.placeholder;

  always_ff @(posedge clk) begin
    if (start_take) begin
      slot_llr_addr[job.slot]   <= job.desc.llr_addr;
      slot_last_index[job.slot] <= job.desc.group_count - 1'b1;
      slot_job_id[job.slot]     <= job.desc.job_id;
    end
  end

  // Size the group, three cycles after the start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      size_valid <= '0;
    end else begin
      size_valid <= {size_valid[SIZE_STAGES-2:0], start_take};
    end
  end

  always_ff @(posedge clk) begin
    size_slot[0]    <= job.slot;
    size_modulation <= job.desc.modulation;
    size_rb_layers  <= RB_LAYERS_W'(job.desc.group_rbs * job.desc.layers);
    for (int stage = 1; stage < SIZE_STAGES; stage++) begin
      size_slot[stage] <= size_slot[stage-1];
    end
    size_bytes <= BYTES_W'(size_rb_layers * rb_layer_bytes(size_modulation));
    if (size_valid[SIZE_STAGES-1]) begin
      slot_tail[size_slot[SIZE_STAGES-1]]   <= size_words;
      slot_stride[size_slot[SIZE_STAGES-1]] <= size_words + 1'b1;
    end
  end

  assign size_round = size_bytes + BYTES_W'(AXI_BEAT_BYTES - 1);
  assign size_words = STRIDE_W'(size_round >> WORD_SHIFT);

  assign group.slot_job_id = slot_job_id;

  // Classify the offered beat
  assign user = llr_user_t'(llr.tuser);
  assign new_group = !in_group && !status_held;
  assign entry_free = !new_group || group.alloc_ready;
  assign last_group = user.group_index == slot_last_index[user.slot];
  assign room = (write_pointer - buffer.read_pointer) != POINTER_W'(BUFFER_WORDS);
  assign current_entry = new_group ? group.alloc_entry : open_entry;

  // The status beat of a job's last group stays offered until its status block
  // is in memory, because the job completes when the core takes that beat.
  always_comb begin
    if (!rst_n) begin
      ready = 1'b0;
    end else if (user.status) begin
      ready = status_held ? group.block_done[held_entry] : entry_free && !last_group;
    end else begin
      ready = entry_free && (even_valid || room);
    end
  end

  assign llr.tready = ready;
  assign data_take = llr.tvalid && ready && !user.status;
  assign close = rst_n && llr.tvalid && user.status && !status_held && entry_free;
  assign open = new_group && (data_take || close);
  assign accept = llr.tvalid && ready && user.status;

  // Report group events
  assign group.open_valid = open;
  assign group.open_entry = group.alloc_entry;
  assign group.open_slot = user.slot;
  assign group.open_index = user.group_index;
  assign group.close_valid = close;
  assign group.close_entry = current_entry;
  assign group.close_word = llr.tdata;
  assign group.accept_valid = accept;
  assign group.accept_entry = status_held ? held_entry : current_entry;

  // The status beat marker in tuser ends the group
  logic unused_last;
  assign unused_last = llr.tlast;

  // Pair the beats, even beat low, and pad a group's odd beat with zeros
  assign write_word = even_valid && (data_take || close);
  assign buffer.write_enable = write_word;
  assign buffer.write_address = write_pointer[POINTER_W-2:0];
  assign buffer.write_data = {data_take ? llr.tdata : AXIS_W'(0), even_data};
  assign buffer.write_pointer = write_pointer;
  assign buffer.end_valid = close;
  assign buffer.end_pointer = write_pointer + POINTER_W'(even_valid);

  always_ff @(posedge clk) begin
    if (data_take && !even_valid) begin
      even_data <= llr.tdata;
    end
  end

  // Track the group in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_group      <= 1'b0;
      status_held   <= 1'b0;
      even_valid    <= 1'b0;
      write_pointer <= '0;
      open_entry    <= '0;
      held_entry    <= '0;
    end else begin
      if (open && data_take) begin
        in_group   <= 1'b1;
        open_entry <= group.alloc_entry;
      end
      if (data_take) begin
        even_valid <= !even_valid;
      end
      if (write_word) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (close) begin
        in_group   <= 1'b0;
        even_valid <= 1'b0;
      end
      if (close && last_group) begin
        status_held <= 1'b1;
        held_entry  <= current_entry;
      end
      if (accept && status_held) begin
        status_held <= 1'b0;
      end
    end
  end

  // Address the group: llr_addr + index * stride * 16, and its status block
  // stride - 1 words above. The 64-bit sums are split into 32-bit halves.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address_valid <= '0;
    end else begin
      address_valid <= {address_valid[ADDRESS_STAGES-2:0], open};
    end
  end

  always_ff @(posedge clk) begin
    // Register the opened group
    address_entry[0] <= group.alloc_entry;
    address_slot     <= user.slot;
    address_index    <= user.group_index;
    for (int stage = 1; stage < ADDRESS_STAGES; stage++) begin
      address_entry[stage] <= address_entry[stage-1];
    end

    // Multiply the index by the stride
    address_product <= address_index * slot_stride[address_slot];
    address_tail[1] <= slot_tail[address_slot];
    address_llr_low <= slot_llr_addr[address_slot][HALF_W-1:0];
    address_llr_high[1] <= slot_llr_addr[address_slot][AXI_ADDR_W-1:HALF_W];

    // Add the low half
    data_low <= (HALF_W + 1)'(address_llr_low) + (HALF_W + 1)'({address_product, WORD_SHIFT'(0)});
    address_tail[2] <= address_tail[1];
    address_llr_high[2] <= address_llr_high[1];

    // Carry into the high half and offset the status block
    data_address[3] <= {address_llr_high[2] + HALF_W'(data_low[HALF_W]), data_low[HALF_W-1:0]};
    block_low           <= (HALF_W + 1)'(data_low[HALF_W-1:0]) +
        (HALF_W + 1)'({address_tail[2], WORD_SHIFT'(0)});

    // Carry into the status block's high half
    data_address[4] <= data_address[3];
    block_address <= {
      data_address[3][AXI_ADDR_W-1:HALF_W] + HALF_W'(block_low[HALF_W]), block_low[HALF_W-1:0]
    };
  end

  assign group.address_valid = address_valid[ADDRESS_STAGES-1];
  assign group.address_entry = address_entry[ADDRESS_STAGES-1];
  assign group.address_data  = data_address[4];
  assign group.address_block = block_address;

endmodule
