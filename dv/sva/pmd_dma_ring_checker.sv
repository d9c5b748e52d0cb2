// DMA ring fetch checker

module pmd_dma_ring_checker
  import pmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  ar_valid,
    input logic                  ar_ready,
    input logic [AXI_ADDR_W-1:0] ar_addr,
    input logic [           7:0] ar_len,
    input logic                  r_valid,
    input logic [AXI_DATA_W-1:0] r_data,
    input logic                  r_error,
    input logic                  r_last,
    input logic                  beat_take,

    input logic                                           enable,
    input logic        [  AXI_ADDR_W-1:0]                 base,
    input logic        [RING_INDEX_W-1:0]                 size,
    input logic        [RING_INDEX_W-1:0]                 tail,
    input logic                                           halted,
    input logic                                           head_clear,
    input logic                                           slot_free,
    input logic        [RING_INDEX_W-1:0]                 head,
    input logic                                           halt,
    input logic                                           busy,
    input logic                                           submit_valid,
    input logic        [  DESC_WORDS-1:0][APB_DATA_W-1:0] submit_image,
    input logic                                           submit_accept,
    input logic                                           fault_valid,
    input fault_code_e                                    fault_code,
    input logic        [    JOB_ID_W-1:0]                 fault_job_id,
    input logic        [ GROUP_IDX_W-1:0]                 fault_group_index
);

  localparam int unsigned ENTRY_SHIFT = $clog2(DESC_BYTES);
  localparam int unsigned BEAT_COUNT_W = $clog2(DESC_BEATS + 1);
  localparam int unsigned DUE_W = 8;

  typedef logic [RING_INDEX_W-1:0] index_t;

  logic                                      reset_seen;
  logic                                      checking;
  logic                                      ar_take;

  // Beats of the requested descriptor read not yet delivered
  logic   [       DUE_W-1:0]                 beats_due;
  logic                                      due_beat;

  // Descriptor as read, beat by beat, and whether any of its beats failed
  logic   [  DESC_BEATS-1:0][AXI_DATA_W-1:0] received;
  logic   [BEAT_COUNT_W-1:0]                 received_count;
  logic                                      received_error;

  // Failed read not yet acknowledged by HALTED
  logic                                      halt_open;
  logic                                      fetch_open;

  // Ring state decoded as the interface specification gives it
  index_t                                    count_mask;
  logic                                      size_valid;
  logic                                      ring_empty;
  logic                                      fetch_due;
  index_t                                    head_next;
  index_t                                    entry_index;
  logic   [  AXI_ADDR_W-1:0]                 entry_addr;

  // Last cycle
  logic                                      rst_before;
  logic                                      ar_held_before;
  logic                                      fetch_due_before;
  logic   [  AXI_ADDR_W-1:0]                 entry_before;
  logic                                      read_end_before;
  logic                                      read_error_before;
  logic                                      waiting_before;
  logic   [  DESC_WORDS-1:0][APB_DATA_W-1:0] image_before;
  logic                                      busy_before;
  logic                                      accept_before;
  logic                                      clear_before;
  index_t                                    head_before;
  index_t                                    head_next_before;

  // Check expressions, one per property
  logic                                      length_ok;
  logic                                      address_ok;
  logic                                      fetch_ok;
  logic                                      one_read_ok;
  logic                                      beat_ok;
  logic                                      read_end_ok;
  logic                                      halt_ok;
  logic                                      fault_ok;
  logic                                      submit_start_ok;
  logic                                      submit_held_ok;
  logic                                      image_ok;
  logic                                      busy_request_ok;
  logic                                      busy_data_ok;
  logic                                      busy_waiting_ok;
  logic                                      busy_ends_ok;
  logic                                      busy_ok;
  logic                                      head_clear_ok;
  logic                                      head_moves_ok;

  // Check only once a reset has been seen, since flops start random in simulation
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checking = rst_n && reset_seen;
  assign ar_take  = ar_valid && ar_ready;
  assign due_beat = r_valid && beats_due != '0;

  // Count the beats owed and collect them. A beat with none owed answers a
  // request from before reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_due      <= '0;
      received_count <= '0;
      received_error <= 1'b0;
      halt_open      <= 1'b0;
    end else begin
      if (due_beat && r_last && (received_error || r_error)) begin
        halt_open <= 1'b1;
      end else if (halted) begin
        halt_open <= 1'b0;
      end
      beats_due <= beats_due + (ar_take ? DUE_W'(ar_len) + 1'b1 : '0) - DUE_W'(due_beat);
      if (ar_take) begin
        received_count <= '0;
        received_error <= 1'b0;
      end else if (due_beat) begin
        received_count <= received_count + 1'b1;
        received_error <= received_error || r_error;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (due_beat && 32'(received_count) < DESC_BEATS) begin
      received[received_count[BEAT_COUNT_W-2:0]] <= r_data;
    end
  end

  // Fetch condition: enabled, not halted, a legal size, an entry ready and a
  // slot free, with no read in flight, no descriptor waiting and no failed
  // read waiting for HALTED
  assign count_mask  = {size[RING_INDEX_W-2:0], 1'b0} - 1'b1;
  assign size_valid  = size != '0 && (size & (size - 1'b1)) == '0;
  assign ring_empty  = ((tail - head) & count_mask) == '0;
  assign fetch_open  = ar_valid || beats_due != '0 || submit_valid || halt_open;
  assign fetch_due   = !fetch_open && enable && !halted && size_valid && !ring_empty && slot_free;
  assign head_next   = (head + 1'b1) & count_mask;
  assign entry_index = head & (size - 1'b1);
  assign entry_addr  = base + (AXI_ADDR_W'(entry_index) << ENTRY_SHIFT);

  always_ff @(posedge clk) begin
    rst_before        <= rst_n;
    ar_held_before    <= rst_n && ar_valid && !ar_ready;
    fetch_due_before  <= rst_n && fetch_due;
    entry_before      <= entry_addr;
    read_end_before   <= rst_n && due_beat && r_last;
    read_error_before <= received_error || r_error;
    waiting_before    <= rst_n && submit_valid && !submit_accept;
    image_before      <= submit_image;
    busy_before       <= rst_n && busy;
    accept_before     <= submit_accept;
    clear_before      <= head_clear;
    head_before       <= head;
    head_next_before  <= head_next;
  end

  // Read request: one 4-beat burst at the entry of RING_HEAD, exactly when
  // the fetch condition held in the cycle before
  assign length_ok = !ar_valid || ar_len == 8'(DESC_BEATS - 1);
  assign address_ok = !(ar_valid && !ar_held_before) || ar_addr == entry_before;
  assign fetch_ok = (ar_valid && !ar_held_before) == fetch_due_before;
  assign one_read_ok = !ar_valid || beats_due == '0;

  // Read data: every owed beat taken, any other beat dropped
  assign beat_ok = !r_valid || beat_take == (beats_due != '0);

  // After the beat with RLAST, the descriptor waits or, after an error, the ring halts
  assign read_end_ok = !read_end_before ||
      (read_error_before ? halt && !submit_valid : submit_valid && !halt);
  assign halt_ok = !halt || read_end_before && read_error_before;
  assign fault_ok = fault_valid == halt && (!fault_valid || fault_code == FAULT_RING_FETCH &&
      fault_job_id == '0 && fault_group_index == GROUP_IDX_W'(head));

  // The descriptor is offered once per read, held with its image until entered
  assign submit_start_ok = !(submit_valid && !waiting_before) ||
      read_end_before && !read_error_before;
  assign submit_held_ok = !waiting_before || submit_valid && submit_image == image_before;
  assign image_ok = !submit_valid || submit_image == received;

  // BUSY covers the request, the data beats, a descriptor waiting for a slot and
  // a failed read until HALTED shows
  assign busy_request_ok = !ar_valid || busy;
  assign busy_data_ok = !beat_take || busy;
  assign busy_waiting_ok = !submit_valid || busy;
  assign busy_ends_ok = !(busy_before && !busy) || accept_before || halted;
  assign busy_ok = busy == (fetch_open && !(halt_open && halted));

  // RING_HEAD moves only by an entry or a base or size write
  assign head_clear_ok = !(rst_before && clear_before) || head == '0;
  assign head_moves_ok = !rst_before || clear_before ||
      head == (accept_before ? head_next_before : head_before);

  a_ring_length :
  assert property (@(posedge clk) !checking || length_ok)
  else $error("descriptor read of %0d beats", 32'(ar_len) + 1);

  a_ring_address :
  assert property (@(posedge clk) !checking || address_ok)
  else $error("descriptor read at %h, entry of RING_HEAD is at %h", ar_addr, entry_before);

  a_fetch :
  assert property (@(posedge clk) !checking || fetch_ok)
  else $error("descriptor read started %0d, fetch condition %0d", ar_valid, fetch_due_before);

  a_one_read :
  assert property (@(posedge clk) !checking || one_read_ok)
  else $error("descriptor read requested with %0d beats of the last one owed", beats_due);

  a_beat_taken :
  assert property (@(posedge clk) !checking || beat_ok)
  else $error("descriptor beat taken %0d with %0d beats owed", beat_take, beats_due);

  a_read_end :
  assert property (@(posedge clk) !checking || read_end_ok)
  else
    $error(
        "after the last beat, error %0d, halt %0d, waiting %0d",
        read_error_before,
        halt,
        submit_valid
    );

  a_halt_cause :
  assert property (@(posedge clk) !checking || halt_ok)
  else $error("ring halted without a failed descriptor read");

  a_halt_fault :
  assert property (@(posedge clk) !checking || fault_ok)
  else $error("RING_FETCH fault %0d does not match the halt %0d", fault_valid, halt);

  a_submit_start :
  assert property (@(posedge clk) !checking || submit_start_ok)
  else $error("descriptor offered without a clean read ending");

  a_submit_held :
  assert property (@(posedge clk) !checking || submit_held_ok)
  else $error("fetched descriptor withdrawn or changed before it entered");

  a_submit_image :
  assert property (@(posedge clk) !checking || image_ok)
  else $error("fetched descriptor differs from the beats read");

  a_busy_request :
  assert property (@(posedge clk) !checking || busy_request_ok)
  else $error("descriptor read requested while RING_CTRL.BUSY is clear");

  a_busy_data :
  assert property (@(posedge clk) !checking || busy_data_ok)
  else $error("descriptor beat taken while RING_CTRL.BUSY is clear");

  a_busy_waiting :
  assert property (@(posedge clk) !checking || busy_waiting_ok)
  else $error("fetched descriptor waits while RING_CTRL.BUSY is clear");

  a_busy :
  assert property (@(posedge clk) !checking || busy_ok)
  else $error("RING_CTRL.BUSY %0d with a fetch open %0d", busy, fetch_open);

  a_busy_ends :
  assert property (@(posedge clk) !checking || busy_ends_ok)
  else $error("RING_CTRL.BUSY fell without an entry or a halt");

  a_head_clear :
  assert property (@(posedge clk) !checking || head_clear_ok)
  else $error("RING_HEAD not zero after a base or size write");

  a_head_moves :
  assert property (@(posedge clk) !checking || head_moves_ok)
  else
    $error(
        "RING_HEAD %0d after %0d, entry %0d, clear %0d",
        head,
        head_before,
        accept_before,
        clear_before
    );

  c_busy_waiting :
  cover property (@(posedge clk) checking && submit_valid && !submit_accept);

endmodule
