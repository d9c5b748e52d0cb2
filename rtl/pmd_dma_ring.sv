// Descriptor ring fetch

module pmd_dma_ring
  import pmd_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          pmd_ring_if.dma         ring,
          pmd_dma_ar_if.requester ar,
          pmd_dma_r_if.sink       r,
          pmd_fault_if.source     fault
);

  localparam int unsigned BEAT_WORDS = AXI_DATA_W / APB_DATA_W;
  localparam int unsigned BEAT_INDEX_W = $clog2(DESC_BEATS);
  localparam int unsigned ENTRY_SHIFT = $clog2(DESC_BYTES);
  localparam logic [7:0] DESC_LEN = 8'(DESC_BEATS - 1);

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_READ,
    FETCH_HOLD,
    FETCH_HALT
  } fetch_state_e;

  typedef logic [RING_INDEX_W-1:0] index_t;

  fetch_state_e                                    state;
  index_t                                          head;
  index_t                                          count_mask;
  index_t                                          entry_mask;
  logic                                            size_valid;
  logic                                            ring_empty;
  logic                                            fetch_start;
  logic         [  AXI_ADDR_W-1:0]                 entry_offset;
  logic         [BEAT_INDEX_W-1:0]                 beat_index;
  logic                                            read_error;
  logic                                            beat_take;
  logic                                            beat_final;
  logic         [  DESC_BEATS-1:0][AXI_DATA_W-1:0] image;

  // Decode the ring size, a power of two from 1 to 256
  assign size_valid = ring.size != '0 && (ring.size & (ring.size - 1'b1)) == '0;
  assign entry_mask = ring.size - 1'b1;
  assign count_mask = {ring.size[RING_INDEX_W-2:0], 1'b0} - 1'b1;

  // RING_HEAD and RING_TAIL count modulo twice the size
  assign ring_empty = ((head ^ ring.tail) & count_mask) == '0;
  assign fetch_start = state == FETCH_IDLE && ring.enable && !ring.halted && size_valid &&
      !ring_empty && ring.slot_free;
  assign entry_offset = AXI_ADDR_W'(head & entry_mask) << ENTRY_SHIFT;

  // Take descriptor beats only once the request has left
  assign beat_take = r.valid && state == FETCH_READ && !ar.valid;
  assign beat_final = beat_take && beat_index == BEAT_INDEX_W'(DESC_BEATS - 1);

  // Fetch sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= FETCH_IDLE;
      head       <= '0;
      ar.valid   <= 1'b0;
      beat_index <= '0;
      read_error <= 1'b0;
    end else begin
      if (ar.valid && ar.ready) begin
        ar.valid <= 1'b0;
      end
      case (state)
        FETCH_IDLE: begin
          if (fetch_start) begin
            ar.valid   <= 1'b1;
            beat_index <= '0;
            read_error <= 1'b0;
            state      <= FETCH_READ;
          end
        end
        FETCH_READ: begin
          if (beat_take) begin
            beat_index <= beat_index + 1'b1;
            read_error <= read_error || r.error;
          end
          if (beat_final) begin
            state <= (read_error || r.error) ? FETCH_HALT : FETCH_HOLD;
          end
        end
        FETCH_HOLD: begin
          if (ring.submit_accept) begin
            head  <= (head + 1'b1) & count_mask;
            state <= FETCH_IDLE;
          end
        end
        default: begin
          // Wait for HALTED to show, so that no read starts in the gap
          if (ring.halted) begin
            state <= FETCH_IDLE;
          end
        end
      endcase

      // A base or size write resets the head, even over a descriptor entering with it
      if (ring.head_clear) begin
        head <= '0;
      end
    end
  end

  // Read request
  always_ff @(posedge clk) begin
    if (fetch_start) begin
      ar.addr <= ring.base + entry_offset;
    end
  end

  assign ar.len = DESC_LEN;

  // Collect the descriptor image
  always_ff @(posedge clk) begin
    if (beat_take) begin
      image[beat_index] <= r.data;
    end
  end

  always_comb begin
    for (int word = 0; word < DESC_WORDS; word++) begin
      ring.submit_image[word] = image[word/BEAT_WORDS][APB_DATA_W*(word%BEAT_WORDS)+:APB_DATA_W];
    end
  end

  assign ring.submit_valid = state == FETCH_HOLD;
  assign ring.head = head;

  // Stay busy after a failed read until HALTED shows, so firmware never sees the ring idle
  // and not halted in between
  assign ring.busy = state == FETCH_READ || state == FETCH_HOLD ||
      (state == FETCH_HALT && !ring.halted);

  // Halt and fault on a failed read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring.halt   <= 1'b0;
      fault.valid <= 1'b0;
    end else begin
      ring.halt   <= beat_final && (read_error || r.error);
      fault.valid <= beat_final && (read_error || r.error);
    end
  end

  assign fault.code = FAULT_RING_FETCH;
  assign fault.job_id = '0;
  assign fault.group_index = GROUP_IDX_W'(head);

  // rlast is not needed, because the beats are counted
  logic unused_last;
  assign unused_last = r.last;

endmodule
