// DMA read arbiter formal harness

module pmd_dma_arbiter_props
  import pmd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ring_valid,
    input logic [AXI_ADDR_W-1:0] ring_addr,
    input logic [           7:0] ring_len,
    input logic                  data_valid,
    input logic [AXI_ADDR_W-1:0] data_addr,
    input logic [           7:0] data_len,
    input logic                  arready,
    input logic                  rvalid,
    input logic [  AXI_ID_W-1:0] rid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast
);

  localparam int unsigned PAGE_SHIFT = $clog2(AXI_BOUNDARY_BYTES);
  localparam int unsigned COUNT_W = 4;

  logic first_cycle;

  pmd_dma_ar_if u_ring_ar (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_dma_ar_if u_data_ar (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_dma_r_if u_ring_r (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_dma_r_if u_data_r (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_axi_if u_axi (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Free stimulus
  assign u_ring_ar.valid = ring_valid;
  assign u_ring_ar.addr  = ring_addr;
  assign u_ring_ar.len   = ring_len;
  assign u_data_ar.valid = data_valid;
  assign u_data_ar.addr  = data_addr;
  assign u_data_ar.len   = data_len;

  assign u_axi.arready   = arready;
  assign u_axi.rvalid    = rvalid;
  assign u_axi.rid       = rid;
  assign u_axi.rdata     = rdata;
  assign u_axi.rresp     = rresp;
  assign u_axi.rlast     = rlast;

  pmd_dma_arbiter u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .ring_ar(u_ring_ar.arbiter),
      .data_ar(u_data_ar.arbiter),
      .ring_r (u_ring_r.source),
      .data_r (u_data_r.source),
      .axi    (u_axi.read_master)
  );

  // Start in reset, and let reset come again at any cycle
  initial first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  r_reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  // Hold each request with its address and length until ready, as both
  // requesters' proofs assert
  logic                  ring_held;
  logic [AXI_ADDR_W-1:0] ring_held_addr;
  logic [           7:0] ring_held_len;
  logic                  data_held;
  logic [AXI_ADDR_W-1:0] data_held_addr;
  logic [           7:0] data_held_len;

  always_ff @(posedge clk) begin
    ring_held      <= rst_n && ring_valid && !u_ring_ar.ready;
    ring_held_addr <= ring_addr;
    ring_held_len  <= ring_len;
    data_held      <= rst_n && data_valid && !u_data_ar.ready;
    data_held_addr <= data_addr;
    data_held_len  <= data_len;
  end

  r_ring_held :
  assume property (@(posedge clk) !ring_held ||
                   ring_valid && ring_addr == ring_held_addr && ring_len == ring_held_len);

  r_data_held :
  assume property (@(posedge clk) !data_held ||
                   data_valid && data_addr == data_held_addr && data_len == data_held_len);

  // Request only legal bursts: on a beat, at most 16 beats, within 4 KB
  function automatic logic burst_legal(logic [AXI_ADDR_W-1:0] addr, logic [7:0] len);
    return addr[$clog2(AXI_BEAT_BYTES)-1:0] == '0 && 32'(len) < AXI_BURST_MAX &&
        32'(addr[PAGE_SHIFT-1:0]) + (32'(len) + 1) * AXI_BEAT_BYTES <= AXI_BOUNDARY_BYTES;
  endfunction

  r_ring_legal :
  assume property (@(posedge clk) !ring_valid || burst_legal(ring_addr, ring_len));

  r_data_legal :
  assume property (@(posedge clk) !data_valid || burst_legal(data_addr, data_len));

  // The ring requests again only after the last beat of its read has reached
  // it, and the read engine keeps at most 8 bursts in flight
  logic               ring_side_open;
  logic [COUNT_W-1:0] data_reads;
  logic               data_read_end;

  assign data_read_end = rvalid && u_axi.rready && rid == AXI_ID_DATA && rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_side_open <= 1'b0;
      data_reads     <= '0;
    end else begin
      if (ring_valid && u_ring_ar.ready) begin
        ring_side_open <= 1'b1;
      end else if (u_ring_r.valid && u_ring_r.last) begin
        ring_side_open <= 1'b0;
      end
      data_reads <= data_reads + COUNT_W'(u_axi.arvalid && arready && u_axi.arid == AXI_ID_DATA) -
          COUNT_W'(data_read_end);
    end
  end

  r_ring_one_read :
  assume property (@(posedge clk) !ring_valid || !ring_side_open);

  r_data_limit :
  assume property (@(posedge clk) !data_valid || 32'(data_reads) < DMA_READS_OUTSTANDING);

  // Return data only for bursts in flight of its ID
  logic ring_open;

  assign ring_open = u_arbiter.u_dma_arbiter_checker.ring_open;

  r_r_legal :
  assume property (@(posedge clk) !(rst_n && rvalid) ||
                   rid == AXI_ID_RING && ring_open || rid == AXI_ID_DATA && data_reads != '0);

  // Tie the checker's bookkeeping to the grant. These lemmas make the
  // checker's properties inductive and are proved with them.
  logic grant_ok;

  always_comb begin
    grant_ok = u_arbiter.u_dma_arbiter_checker.reset_seen;
    grant_ok &= !(u_arbiter.hold_ring && u_arbiter.hold_data);
    grant_ok &= u_arbiter.u_dma_arbiter_checker.ar_held_before ==
        (u_arbiter.hold_ring || u_arbiter.hold_data);
    grant_ok &= (!u_arbiter.hold_ring || ring_held) && (!u_arbiter.hold_data || data_held);
    grant_ok &= !ring_open || ring_side_open;
    grant_ok &= !ring_side_open || ring_open ||
        u_arbiter.r_valid && u_arbiter.r_id == AXI_ID_RING && u_arbiter.r_last;
    grant_ok &= 32'(data_reads) <= DMA_READS_OUTSTANDING;
    grant_ok &= u_arbiter.u_dma_arbiter_checker.ring_passed == '0 || !u_arbiter.hold_data;
    grant_ok &= u_arbiter.u_dma_arbiter_checker.data_passed == '0 ||
        !u_arbiter.hold_ring && (u_arbiter.hold_data || ring_side_open);
  end

  a_lemma_grant :
  assert property (@(posedge clk) !rst_n || grant_ok);

  // Reach both requests waiting, a descriptor read passing a waiting group
  // read, and interleaved beats of both IDs
  c_both_waiting :
  cover property (@(posedge clk) rst_n && ring_valid && data_valid && !arready);

  c_ring_passes :
  cover property (@(posedge clk) u_arbiter.u_dma_arbiter_checker.data_passed == 2'd1 &&
                  rst_n && data_valid && u_data_ar.ready);

  c_interleaved :
  cover property (@(posedge clk) rst_n && ring_open && data_reads != '0 && u_ring_r.valid &&
                  rvalid && rid == AXI_ID_DATA);

  // Reach a reset with reads in flight and a read after it
  logic reset_in_flight;

  initial reset_in_flight = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n && !first_cycle && (ring_open || data_reads != '0)) reset_in_flight <= 1'b1;
  end

  c_read_after_reset :
  cover property (@(posedge clk) rst_n && reset_in_flight && u_axi.arvalid && arready);

endmodule
