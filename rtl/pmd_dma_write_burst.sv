// DMA write burst issue

module pmd_dma_write_burst
  import pmd_pkg::*;
#(
    parameter  int unsigned GROUPS       = 4,
    parameter  int unsigned BUFFER_WORDS = 64,
    localparam int unsigned GROUP_W      = $clog2(GROUPS),
    localparam int unsigned POINTER_W    = $clog2(BUFFER_WORDS) + 1
) (
    input logic                    clk,
    input logic                    rst_n,
          pmd_axi_if.write_master  axi,
          pmd_dma_group_if.burst   group,
          pmd_dma_burst_if.burst   burst,
          pmd_dma_buffer_if.reader buffer
);

  localparam int unsigned BEAT_SHIFT = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned PAGE_BEATS = AXI_BOUNDARY_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned PAGE_SHIFT = $clog2(AXI_BOUNDARY_BYTES);
  localparam int unsigned PAGE_W = AXI_ADDR_W - PAGE_SHIFT;
  localparam int unsigned BEAT_W = $clog2(PAGE_BEATS);
  localparam int unsigned LENGTH_W = $clog2(AXI_BURST_MAX);
  localparam int unsigned ENTRY_COUNT_W = $clog2(GROUPS + 1);
  localparam int unsigned BURST_QUEUE_DEPTH = 4;
  localparam int unsigned BURST_COUNT_W = $clog2(BURST_QUEUE_DEPTH + 1);
  localparam int unsigned OUTSTANDING_W = $clog2(DMA_WRITES_OUTSTANDING + 1);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic [GROUP_W-1:0]    entry;
    logic [AXI_ADDR_W-1:0] address;
  } group_address_t;

  typedef struct packed {
    logic [GROUP_W-1:0]  entry;
    logic [PAGE_W-1:0]   page;
    logic [BEAT_W-1:0]   beat;
    logic [LENGTH_W-1:0] length;
  } data_burst_t;

  typedef struct packed {
    logic                block;
    logic [LENGTH_W-1:0] length;
    logic [AXIS_W-1:0]   word;
  } write_burst_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } write_beat_t;

  // Group queues
  group_address_t                            address_head;
  logic           [       ENTRY_COUNT_W-1:0] address_count;
  logic                                      address_empty;
  logic           [           POINTER_W-1:0] end_head;
  logic           [       ENTRY_COUNT_W-1:0] end_count;
  logic                                      end_empty;
  logic                                      finish;

  // Splitter
  logic                                      split_active;
  logic           [             GROUP_W-1:0] split_entry;
  logic           [              PAGE_W-1:0] split_page;
  logic           [              PAGE_W-1:0] split_page_next;
  logic           [              BEAT_W-1:0] split_beat;
  logic           [           POINTER_W-1:0] split_pointer;
  logic           [DMA_WRITE_SEQUENCE_W-1:0] formed_count;
  logic           [           POINTER_W-1:0] split_limit;
  logic           [           POINTER_W-1:0] available;
  logic           [                BEAT_W:0] page_room;
  logic           [              LENGTH_W:0] full_length;
  logic           [              LENGTH_W:0] split_length;
  logic           [                BEAT_W:0] beat_sum;
  logic                                      emit_full;
  logic                                      emit_tail;
  logic                                      emit;

  // Burst queue and write address
  data_burst_t                               burst_head;
  logic           [       BURST_COUNT_W-1:0] burst_count;
  logic                                      burst_empty;
  logic                                      burst_full;
  logic                                      aw_valid;
  logic           [          AXI_ADDR_W-1:0] aw_address;
  logic           [            LENGTH_W-1:0] aw_length;
  logic                                      aw_block;
  logic           [             GROUP_W-1:0] aw_entry;
  logic           [              AXIS_W-1:0] aw_word;
  logic           [       OUTSTANDING_W-1:0] issued;
  logic                                      can_load;
  logic                                      load_block;
  logic                                      load_data;
  logic                                      aw_take;
  logic                                      response_take;

  // Write data
  write_burst_t                              write_head;
  logic           [       OUTSTANDING_W-1:0] write_count;
  logic                                      write_empty;
  logic           [            LENGTH_W-1:0] write_beat;
  logic           [           POINTER_W-1:0] read_pointer;
  logic                                      read_issue;
  logic                                      read_last;
  logic                                      stage_valid;
  logic                                      stage_block;
  logic                                      stage_last;
  logic           [              AXIS_W-1:0] stage_word;
  write_beat_t                               out_head;
  logic                                      out_empty;
  logic           [         OUT_COUNT_W-1:0] out_count;
  logic                                      w_take;

  // Queue each group's address and end pointer
  pmd_dma_write_fifo #(
      .WIDTH($bits(group_address_t)),
      .DEPTH(GROUPS)
  ) u_address_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (group.address_valid),
      .push_data({group.address_entry, group.address_data}),
      .pop      (finish),
      .head     (address_head),
      .count    (address_count)
  );

  pmd_dma_write_fifo #(
      .WIDTH(POINTER_W),
      .DEPTH(GROUPS)
  ) u_end_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (buffer.end_valid),
      .push_data(buffer.end_pointer),
      .pop      (finish),
      .head     (end_head),
      .count    (end_count)
  );

  assign address_empty = address_count == '0;
  assign end_empty = end_count == '0;

  // Size the next burst of the head group. A burst is cut at 16 beats and at
  // the 4 KB boundary, and a short burst waits for the group to close.
  assign split_limit = end_empty ? buffer.write_pointer : end_head;
  assign available = split_limit - split_pointer;
  assign page_room = (BEAT_W + 1)'(PAGE_BEATS) - (BEAT_W + 1)'(split_beat);
  assign full_length = (page_room < (BEAT_W + 1)'(AXI_BURST_MAX)) ?
      (LENGTH_W + 1)'(page_room) : (LENGTH_W + 1)'(AXI_BURST_MAX);
  assign emit_full = split_active && available >= POINTER_W'(full_length);
  assign emit_tail = split_active && !end_empty && available != '0;
  assign emit = (emit_full || emit_tail) && !burst_full;
  assign split_length = emit_full ? full_length : (LENGTH_W + 1)'(available);
  assign finish = split_active && !end_empty && available == '0;
  assign beat_sum = (BEAT_W + 1)'(split_beat) + (BEAT_W + 1)'(split_length);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_active  <= 1'b0;
      split_pointer <= '0;
      formed_count  <= '0;
    end else begin
      if (!split_active && !address_empty) begin
        split_active <= 1'b1;
      end
      if (finish) begin
        split_active <= 1'b0;
      end
      if (emit) begin
        split_pointer <= split_pointer + POINTER_W'(split_length);
        formed_count  <= formed_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!split_active) begin
      split_entry     <= address_head.entry;
      split_page      <= address_head.address[AXI_ADDR_W-1:PAGE_SHIFT];
      split_page_next <= address_head.address[AXI_ADDR_W-1:PAGE_SHIFT] + 1'b1;
      split_beat      <= address_head.address[PAGE_SHIFT-1:BEAT_SHIFT];
    end else if (emit) begin
      split_beat <= beat_sum[BEAT_W-1:0];
      if (beat_sum[BEAT_W]) begin
        split_page <= split_page_next;
      end
    end
  end

  assign burst.formed_valid = finish;
  assign burst.formed_entry = split_entry;
  assign burst.formed_count = formed_count;

  // Queue the formed bursts
  assign burst_empty = burst_count == '0;
  assign burst_full = burst_count == BURST_COUNT_W'(BURST_QUEUE_DEPTH);

  pmd_dma_write_fifo #(
      .WIDTH($bits(data_burst_t)),
      .DEPTH(BURST_QUEUE_DEPTH)
  ) u_burst_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (emit),
      .push_data({split_entry, split_page, split_beat, LENGTH_W'(split_length - 1'b1)}),
      .pop      (load_data),
      .head     (burst_head),
      .count    (burst_count)
  );

  // Load the write address, status blocks first, with at most the allowed
  // number of bursts between the load and the write response
  assign can_load = (!aw_valid || axi.awready) &&
      (32'(issued) + 32'(aw_valid) < DMA_WRITES_OUTSTANDING);
  assign load_block = can_load && burst.block_valid;
  assign load_data = can_load && !burst.block_valid && !burst_empty;
  assign burst.block_ready = load_block;
  assign aw_take = axi.awvalid && axi.awready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
    end else if (load_block || load_data) begin
      aw_valid <= 1'b1;
    end else if (axi.awready) begin
      aw_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_block) begin
      aw_address <= burst.block_address;
      aw_length  <= '0;
      aw_block   <= 1'b1;
      aw_entry   <= burst.block_entry;
      aw_word    <= burst.block_word;
    end else if (load_data) begin
      aw_address <= {burst_head.page, burst_head.beat, BEAT_SHIFT'(0)};
      aw_length  <= burst_head.length;
      aw_block   <= 1'b0;
      aw_entry   <= burst_head.entry;
    end
  end

  assign axi.awid = AXI_ID_WRITE;
  assign axi.awaddr = aw_address;
  assign axi.awlen = 8'(aw_length);
  assign axi.awsize = AXI_SIZE_BEAT;
  assign axi.awburst = AXI_BURST_INCR;
  assign axi.awlock = 1'b0;
  assign axi.awcache = AXI_CACHE_MODIFIABLE;
  assign axi.awprot = '0;
  assign axi.awqos = '0;
  assign axi.awvalid = rst_n && aw_valid;

  assign burst.issue_valid = aw_take;
  assign burst.issue_block = aw_block;
  assign burst.issue_entry = aw_entry;

  // Count bursts between address and response. A response with none
  // outstanding belongs to a request from before reset and is dropped.
  assign axi.bready = rst_n;
  assign response_take = axi.bvalid && axi.bready && issued != '0;
  assign burst.response_valid = response_take;
  assign burst.response_error = axi.bresp[1];

  // Every write uses one ID, and SLVERR and DECERR both count as errors
  logic unused_response;
  assign unused_response = ^{axi.bid, axi.bresp[0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
    end else begin
      issued <= issued + OUTSTANDING_W'(aw_take) - OUTSTANDING_W'(response_take);
    end
  end

  // Queue the data of each burst whose address has been taken
  pmd_dma_write_fifo #(
      .WIDTH($bits(write_burst_t)),
      .DEPTH(DMA_WRITES_OUTSTANDING)
  ) u_write_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_take),
      .push_data({aw_block, aw_length, aw_word}),
      .pop      (read_issue && read_last),
      .head     (write_head),
      .count    (write_count)
  );

  // Read the beats ahead into the output queue
  assign write_empty = write_count == '0;
  assign read_issue = !write_empty && (32'(out_count) + 32'(stage_valid) < OUT_DEPTH);
  assign read_last = write_beat == write_head.length;
  assign buffer.read_enable = read_issue && !write_head.block;
  assign buffer.read_address = read_pointer[POINTER_W-2:0];
  assign buffer.read_pointer = read_pointer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_beat   <= '0;
      read_pointer <= '0;
      stage_valid  <= 1'b0;
    end else begin
      stage_valid <= read_issue;
      if (read_issue) begin
        write_beat <= read_last ? '0 : write_beat + 1'b1;
      end
      if (buffer.read_enable) begin
        read_pointer <= read_pointer + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      stage_block <= write_head.block;
      stage_word  <= write_head.word;
      stage_last  <= read_last;
    end
  end

  pmd_dma_write_fifo #(
      .WIDTH($bits(write_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (stage_valid),
      .push_data({stage_block ? AXI_DATA_W'(stage_word) : buffer.read_data, stage_last}),
      .pop      (w_take),
      .head     (out_head),
      .count    (out_count)
  );

  // Drive the write data
  assign out_empty = out_count == '0;
  assign axi.wvalid = rst_n && !out_empty;
  assign axi.wdata = out_head.data;
  assign axi.wstrb = '1;
  assign axi.wlast = out_head.last;
  assign w_take = axi.wvalid && axi.wready;

endmodule
