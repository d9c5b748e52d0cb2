// AXI4 master checker

module pmd_axi_checker
  import pmd_pkg::*;
#(
    parameter int unsigned DATA_READS = DMA_READS_OUTSTANDING,
    parameter int unsigned RING_READS = 1,
    parameter int unsigned WRITES     = DMA_WRITES_OUTSTANDING
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  awlock,
    input logic [           3:0] awcache,
    input logic [           2:0] awprot,
    input logic [           3:0] awqos,
    input logic                  awvalid,
    input logic                  awready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wlast,
    input logic                  wvalid,
    input logic                  wready,
    input logic [  AXI_ID_W-1:0] bid,
    input logic [           1:0] bresp,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [           7:0] arlen,
    input logic [           2:0] arsize,
    input logic [           1:0] arburst,
    input logic                  arlock,
    input logic [           3:0] arcache,
    input logic [           2:0] arprot,
    input logic [           3:0] arqos,
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] rid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast,
    input logic                  rvalid,
    input logic                  rready
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned BURST_QUEUE = 16;
  localparam int unsigned BURST_QUEUE_W = $clog2(BURST_QUEUE);

  logic                     aw_take;
  logic                     w_take;
  logic                     b_take;
  logic                     ar_take;
  logic                     r_take;
  logic                     r_ring;

  // Bursts between request and response, and those left over from before reset
  logic [      COUNT_W-1:0] writes;
  logic [      COUNT_W-1:0] data_reads;
  logic [      COUNT_W-1:0] ring_reads;
  logic [      COUNT_W-1:0] stale_writes;
  logic [      COUNT_W-1:0] stale_data_reads;
  logic [      COUNT_W-1:0] stale_ring_reads;
  logic                     b_stale;
  logic                     r_stale;

  // Write bursts whose address was taken and whose data is not complete
  logic [              7:0] w_length         [BURST_QUEUE];
  logic [BURST_QUEUE_W-1:0] w_head;
  logic [BURST_QUEUE_W-1:0] w_tail;
  logic [      COUNT_W-1:0] w_bursts;
  logic [              7:0] w_beat;
  logic                     w_burst_known;

  initial begin
    writes = '0;
    data_reads = '0;
    ring_reads = '0;
    stale_writes = '0;
    stale_data_reads = '0;
    stale_ring_reads = '0;
    w_head = '0;
    w_tail = '0;
    w_bursts = '0;
    w_beat = '0;
  end

  assign aw_take = awvalid && awready;
  assign w_take = wvalid && wready;
  assign b_take = bvalid && bready;
  assign ar_take = arvalid && arready;
  assign r_take = rvalid && rready;
  assign r_ring = rid == AXI_ID_RING;
  assign b_stale = b_take && writes == '0;
  assign r_stale = r_take && (r_ring ? ring_reads == '0 : data_reads == '0);
  assign w_burst_known = w_bursts != '0;

  // Count requests and responses. Reset turns the bursts in flight into stale
  // ones, whose responses may still arrive after it.
  always @(posedge clk) begin
    if (!rst_n) begin
      stale_writes     <= stale_writes + writes;
      stale_data_reads <= stale_data_reads + data_reads;
      stale_ring_reads <= stale_ring_reads + ring_reads;
      writes           <= '0;
      data_reads       <= '0;
      ring_reads       <= '0;
      w_head           <= '0;
      w_tail           <= '0;
      w_bursts         <= '0;
      w_beat           <= '0;
    end else begin
      writes <= writes + COUNT_W'(aw_take) - COUNT_W'(b_take && !b_stale);
      if (b_stale && stale_writes != '0) begin
        stale_writes <= stale_writes - 1'b1;
      end
      data_reads <= data_reads + COUNT_W'(ar_take && arid != AXI_ID_RING) -
          COUNT_W'(r_take && rlast && !r_ring && !r_stale);
      ring_reads <= ring_reads + COUNT_W'(ar_take && arid == AXI_ID_RING) -
          COUNT_W'(r_take && rlast && r_ring && !r_stale);
      if (r_take && rlast && r_stale && !r_ring && stale_data_reads != '0) begin
        stale_data_reads <= stale_data_reads - 1'b1;
      end
      if (r_take && rlast && r_stale && r_ring && stale_ring_reads != '0) begin
        stale_ring_reads <= stale_ring_reads - 1'b1;
      end

      // Follow the write data burst by burst
      if (aw_take) begin
        w_length[w_tail] <= awlen;
        w_tail           <= w_tail + 1'b1;
      end
      if (w_take) begin
        w_beat <= wlast ? '0 : w_beat + 1'b1;
        if (wlast) begin
          w_head <= w_head + 1'b1;
        end
      end
      w_bursts <= w_bursts + COUNT_W'(aw_take) - COUNT_W'(w_take && wlast);
    end
  end

  // Skip edges at time 0, where random initial values can give clk an edge
  default clocking @(posedge clk);
  endclocking

  default disable iff ($time == 0);

  // Nothing valid in reset, responses taken from the first cycle after it
  a_reset_quiet :
  assert property (!rst_n |-> !awvalid && !wvalid && !arvalid && !bready && !rready)
  else $error("AXI activity while rst_n is low");

  a_ready_out_of_reset :
  assert property (rst_n |-> bready && rready)
  else $error("bready or rready low out of reset");

  // Valid held until ready, payload stable
  a_aw_stable :
  assert property (disable iff (!rst_n || $time == 0) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}
  ))
  else $error("write address changed or withdrawn before awready");

  a_w_stable :
  assert property (disable iff (!rst_n || $time == 0) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("write data changed or withdrawn before wready");

  a_ar_stable :
  assert property (disable iff (!rst_n || $time == 0) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}
  ))
  else $error("read address changed or withdrawn before arready");

  a_b_stable :
  assert property (disable iff (!rst_n || $time == 0) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else $error("write response changed or withdrawn before bready");

  a_r_stable :
  assert property (disable iff (!rst_n || $time == 0) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else $error("read data changed or withdrawn before rready");

  // Burst shape: INCR, 16-byte beats, at most 16 beats, aligned, within 4 KB
  a_aw_shape :
  assert property (disable iff (!rst_n || $time == 0) awvalid |-> awsize == AXI_SIZE_BEAT &&
      awburst == AXI_BURST_INCR && 32'(awlen) < AXI_BURST_MAX && awaddr[3:0] == '0 &&
      awid == AXI_ID_WRITE && wstrb == '1)
  else $error("write burst %h length %0d size %0d burst %0d", awaddr, awlen, awsize, awburst);

  a_aw_page :
  assert property (disable iff (!rst_n || $time == 0) awvalid |->
      32'(awaddr[11:0]) + (32'(awlen) + 1) * AXI_BEAT_BYTES <= AXI_BOUNDARY_BYTES)
  else $error("write burst at %h of %0d beats crosses 4 KB", awaddr, 32'(awlen) + 1);

  a_ar_shape :
  assert property (disable iff (!rst_n || $time == 0) arvalid |-> arsize == AXI_SIZE_BEAT &&
      arburst == AXI_BURST_INCR && 32'(arlen) < AXI_BURST_MAX && araddr[3:0] == '0 &&
      (arid == AXI_ID_DATA || arid == AXI_ID_RING))
  else $error("read burst %h length %0d size %0d id %0d", araddr, arlen, arsize, arid);

  a_ar_page :
  assert property (disable iff (!rst_n || $time == 0) arvalid |->
      32'(araddr[11:0]) + (32'(arlen) + 1) * AXI_BEAT_BYTES <= AXI_BOUNDARY_BYTES)
  else $error("read burst at %h of %0d beats crosses 4 KB", araddr, 32'(arlen) + 1);

  // Write data only for bursts whose address was taken, WLAST on the last beat
  a_w_after_aw :
  assert property (disable iff (!rst_n || $time == 0) wvalid |-> w_burst_known)
  else $error("write data with no write address taken");

  a_wlast :
  assert property (disable iff (!rst_n || $time == 0) w_take && w_burst_known |->
      wlast == (w_beat == w_length[w_head]))
  else $error("wlast %0d on beat %0d of a %0d-beat burst", wlast, w_beat, w_length[w_head] + 1);

  // Bursts in flight
  a_writes_outstanding :
  assert property (disable iff (!rst_n || $time == 0) 32'(writes) <= WRITES)
  else $error("%0d write bursts in flight", writes);

  a_data_reads_outstanding :
  assert property (disable iff (!rst_n || $time == 0) 32'(data_reads) <= DATA_READS)
  else $error("%0d group read bursts in flight", data_reads);

  a_ring_reads_outstanding :
  assert property (disable iff (!rst_n || $time == 0) 32'(ring_reads) <= RING_READS)
  else $error("%0d descriptor reads in flight", ring_reads);

  // Every response answers a request, or one made before the last reset
  a_b_matched :
  assert property (disable iff (!rst_n || $time == 0) b_stale |-> stale_writes != '0)
  else $error("write response with no write outstanding");

  a_r_matched :
  assert property (disable iff (!rst_n || $time == 0) r_stale |->
      (r_ring ? stale_ring_reads != '0 : stale_data_reads != '0))
  else $error("read data with no read of ID %0d outstanding", rid);

  c_writes_full :
  cover property (disable iff (!rst_n || $time == 0) 32'(writes) == WRITES);

  c_stale_write_response :
  cover property (disable iff (!rst_n || $time == 0) b_stale);

  c_wait_on_awready :
  cover property (disable iff (!rst_n || $time == 0) awvalid && !awready);

  c_wait_on_wready :
  cover property (disable iff (!rst_n || $time == 0) wvalid && !wready);

endmodule
