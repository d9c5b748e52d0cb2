// DMA ring fetch formal harness

module pmd_dma_ring_props
  import pmd_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    enable,
    input logic [  AXI_ADDR_W-1:0] base,
    input logic [RING_INDEX_W-1:0] size,
    input logic [RING_INDEX_W-1:0] tail,
    input logic                    halted,
    input logic                    head_clear,
    input logic                    slot_free,
    input logic                    submit_accept,
    input logic                    ar_ready,
    input logic                    r_valid,
    input logic [  AXI_DATA_W-1:0] r_data,
    input logic                    r_error,
    input logic                    r_last
);

  logic first_cycle;

  pmd_ring_if u_ring_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_dma_ar_if u_ar (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_dma_r_if u_r (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_fault_if u_fault (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Free stimulus
  assign u_ring_if.enable        = enable;
  assign u_ring_if.base          = base;
  assign u_ring_if.size          = size;
  assign u_ring_if.tail          = tail;
  assign u_ring_if.halted        = halted;
  assign u_ring_if.head_clear    = head_clear;
  assign u_ring_if.slot_free     = slot_free;
  assign u_ring_if.submit_accept = submit_accept;

  assign u_ar.ready              = ar_ready;
  assign u_r.valid               = r_valid;
  assign u_r.data                = r_data;
  assign u_r.error               = r_error;
  assign u_r.last                = r_last;

  pmd_dma_ring u_ring (
      .clk  (clk),
      .rst_n(rst_n),
      .ring (u_ring_if.dma),
      .ar   (u_ar.requester),
      .r    (u_r.sink),
      .fault(u_fault.source)
  );

  // Start in reset, and let reset come again at any cycle
  initial first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  r_reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  // Keep the base on a descriptor, as RING_BASE_LO does, and enter a
  // descriptor only while one is offered
  r_base_aligned :
  assume property (@(posedge clk) base[$clog2(DESC_BYTES)-1:0] == '0);

  r_accept_offered :
  assume property (@(posedge clk) !submit_accept || u_ring_if.submit_valid);

  // Deliver the beats of the requested read with RLAST on the last. A beat
  // with none owed stands for a response from before reset and may come at any time.
  logic [7:0] beats_due;

  assign beats_due = u_ring.u_dma_ring_checker.beats_due;

  r_r_last :
  assume property (@(posedge clk) !(r_valid && beats_due != '0) || r_last == (beats_due == 8'd1));

  // Tie the checkers' bookkeeping to the fetch state. These lemmas make the
  // checkers' properties inductive and are proved with them.
  localparam int unsigned BEAT_INDEX_W = $clog2(DESC_BEATS);

  logic fetch_ok;
  logic image_ok;

  always_comb begin
    fetch_ok = u_ring.u_dma_ring_checker.reset_seen && u_ring.u_dma_ar_checker.reset_seen;
    case (u_ring.state)
      2'd1: begin
        if (u_ar.valid) begin
          fetch_ok &= beats_due == '0 && u_ring.beat_index == '0 && !u_ring.read_error;
          fetch_ok &= u_ar.addr[$clog2(DESC_BYTES)-1:0] == '0;
        end else begin
          fetch_ok &= 32'(beats_due) == DESC_BEATS - 32'(u_ring.beat_index);
          fetch_ok &= 32'(u_ring.u_dma_ring_checker.received_count) == 32'(u_ring.beat_index);
          fetch_ok &= u_ring.read_error == u_ring.u_dma_ring_checker.received_error;
        end
        fetch_ok &= !u_ring_if.halt;
      end
      2'd2: begin
        fetch_ok &= !u_ar.valid && beats_due == '0 && !u_ring_if.halt;
      end
      default: begin
        fetch_ok &= !u_ar.valid && beats_due == '0;
      end
    endcase
    fetch_ok &= u_ring.u_dma_ring_checker.halt_open == (u_ring.state == 2'd3);
    fetch_ok &= u_ring_if.halt == u_fault.valid;
    fetch_ok &= !u_ring_if.halt || u_ring.state == 2'd3;
    fetch_ok &= !u_ring.u_dma_ar_checker.held || u_ar.valid;
    fetch_ok &= !u_ring.u_dma_ring_checker.ar_held_before || u_ar.valid;

    image_ok = 1'b1;
    for (int beat = 0; beat < DESC_BEATS; beat++) begin
      if (u_ring.state == 2'd2 ||
          u_ring.state == 2'd1 && !u_ar.valid && beat < 32'(u_ring.beat_index)) begin
        image_ok &= u_ring.image[beat] == u_ring.u_dma_ring_checker.received[beat];
      end
    end
  end

  a_lemma_fetch :
  assert property (@(posedge clk) !rst_n || fetch_ok);

  a_lemma_image :
  assert property (@(posedge clk) !rst_n || image_ok);

  // Reach a halt, a fetch after it, a wrap of RING_HEAD and a dropped beat
  logic halt_seen;

  initial halt_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) halt_seen <= 1'b0;
    else if (u_ring_if.halt) halt_seen <= 1'b1;
  end

  c_read_error :
  cover property (@(posedge clk) rst_n && u_ring_if.halt);

  c_read_after_halt :
  cover property (@(posedge clk) rst_n && halt_seen && u_ar.valid && ar_ready);

  c_ring_wrap :
  cover property (@(posedge clk) rst_n && submit_accept && !head_clear &&
                  u_ring.head != '0 && u_ring.u_dma_ring_checker.head_next == '0);

  c_beat_dropped :
  cover property (@(posedge clk) rst_n && r_valid && beats_due == '0 && u_ring.state == 2'd1);

  // Reach a reset with a read in flight and a read after it
  logic reset_in_flight;

  initial reset_in_flight = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n && !first_cycle && beats_due != '0) reset_in_flight <= 1'b1;
  end

  c_read_after_reset :
  cover property (@(posedge clk) rst_n && reset_in_flight && u_ar.valid && ar_ready);

endmodule
