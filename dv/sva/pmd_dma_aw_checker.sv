// DMA write channel checker

module pmd_dma_aw_checker
  import pmd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  awvalid,
    input logic                  awready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wlast,
    input logic                  wvalid,
    input logic                  wready,
    input logic                  bvalid,
    input logic                  bready
);

  localparam int unsigned BEAT_SHIFT = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned PAGE_SHIFT = $clog2(AXI_BOUNDARY_BYTES);
  localparam int unsigned QUEUE_DEPTH = DMA_WRITES_OUTSTANDING;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned COUNT_W = QUEUE_W + 1;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
  } address_t;

  logic                      reset_seen;
  logic                      checking;
  logic                      aw_take;
  logic                      w_take;
  logic                      b_take;
  address_t                  address;

  // Bursts whose address was taken and whose response has not arrived
  logic     [   COUNT_W-1:0] writes;

  // Lengths of the bursts whose address was taken and whose data is not complete
  logic     [           7:0] w_length        [QUEUE_DEPTH];
  logic     [   QUEUE_W-1:0] w_head;
  logic     [   QUEUE_W-1:0] w_tail;
  logic     [   COUNT_W-1:0] w_bursts;
  logic     [           7:0] w_beat;

  // Channels offered last cycle and not taken
  logic                      aw_held;
  address_t                  aw_held_address;
  logic                      w_held;
  logic     [AXI_DATA_W-1:0] w_held_data;
  logic     [AXI_STRB_W-1:0] w_held_strb;
  logic                      w_held_last;

  // Check expressions, one per property
  logic                      quiet_ok;
  logic                      bready_ok;
  logic                      aw_held_ok;
  logic                      w_held_ok;
  logic                      shape_ok;
  logic                      page_ok;
  logic                      w_after_aw_ok;
  logic                      wlast_ok;
  logic                      outstanding_ok;

  // Check only once a reset has been seen, since flops start random in simulation
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checking = rst_n && reset_seen;
  assign aw_take  = awvalid && awready;
  assign w_take   = wvalid && wready;
  assign b_take   = bvalid && bready;
  assign address  = '{id: awid, addr: awaddr, len: awlen, size: awsize, burst: awburst};

  // Count bursts and follow the write data burst by burst. A response with
  // none outstanding answers a request from before reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes   <= '0;
      w_head   <= '0;
      w_tail   <= '0;
      w_bursts <= '0;
      w_beat   <= '0;
    end else begin
      writes <= writes + COUNT_W'(aw_take) - COUNT_W'(b_take && writes != '0);
      if (aw_take) begin
        w_tail <= w_tail + 1'b1;
      end
      if (w_take && w_bursts != '0) begin
        w_beat <= wlast ? '0 : w_beat + 1'b1;
        if (wlast) begin
          w_head <= w_head + 1'b1;
        end
      end
      w_bursts <= w_bursts + COUNT_W'(aw_take) - COUNT_W'(w_take && wlast && w_bursts != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      w_length[w_tail] <= awlen;
    end
  end

  always_ff @(posedge clk) begin
    aw_held         <= rst_n && awvalid && !awready;
    aw_held_address <= address;
    w_held          <= rst_n && wvalid && !wready;
    w_held_data     <= wdata;
    w_held_strb     <= wstrb;
    w_held_last     <= wlast;
  end

  assign quiet_ok = rst_n || !awvalid && !wvalid && !bready;
  assign bready_ok = bready;
  assign aw_held_ok = !aw_held || awvalid && address == aw_held_address;
  assign w_held_ok = !w_held ||
      wvalid && wdata == w_held_data && wstrb == w_held_strb && wlast == w_held_last;
  assign shape_ok = (!awvalid || awid == AXI_ID_WRITE && awsize == AXI_SIZE_BEAT &&
      awburst == AXI_BURST_INCR && 32'(awlen) < AXI_BURST_MAX &&
      awaddr[BEAT_SHIFT-1:0] == '0) && (!wvalid || wstrb == '1);
  assign page_ok = !awvalid ||
      32'(awaddr[PAGE_SHIFT-1:0]) + (32'(awlen) + 1) * AXI_BEAT_BYTES <= AXI_BOUNDARY_BYTES;
  assign w_after_aw_ok = !wvalid || w_bursts != '0;
  assign wlast_ok = !(w_take && w_bursts != '0) || wlast == (w_beat == w_length[w_head]);
  assign outstanding_ok = 32'(writes) <= DMA_WRITES_OUTSTANDING;

  // Nothing offered in reset, responses taken out of it
  a_reset_quiet :
  assert property (@(posedge clk) !reset_seen || quiet_ok)
  else $error("write channel active while rst_n is low");

  a_bready :
  assert property (@(posedge clk) !checking || bready_ok)
  else $error("bready low out of reset");

  // Valid held until ready, payload stable
  a_aw_held :
  assert property (@(posedge clk) !checking || aw_held_ok)
  else $error("write address withdrawn or changed before awready");

  a_w_held :
  assert property (@(posedge clk) !checking || w_held_ok)
  else $error("write data withdrawn or changed before wready");

  // Burst shape and the 4 KB rule
  a_aw_shape :
  assert property (@(posedge clk) !checking || shape_ok)
  else $error("write burst %h length %0d size %0d burst %0d", awaddr, awlen, awsize, awburst);

  a_aw_page :
  assert property (@(posedge clk) !checking || page_ok)
  else $error("write burst at %h of %0d beats crosses 4 KB", awaddr, 32'(awlen) + 1);

  // Data only for a taken address, WLAST on the last beat
  a_w_after_aw :
  assert property (@(posedge clk) !checking || w_after_aw_ok)
  else $error("write data with no write address taken");

  a_wlast :
  assert property (@(posedge clk) !checking || wlast_ok)
  else $error("wlast %0d on beat %0d of a %0d-beat burst", wlast, w_beat, w_length[w_head] + 1);

  // Bursts in flight
  a_writes_outstanding :
  assert property (@(posedge clk) !checking || outstanding_ok)
  else $error("%0d write bursts in flight", writes);

  c_writes_full :
  cover property (@(posedge clk) checking && 32'(writes) == DMA_WRITES_OUTSTANDING);

  c_aw_wait :
  cover property (@(posedge clk) checking && aw_held && !awready);

  c_w_wait :
  cover property (@(posedge clk) checking && w_held && !wready);

endmodule
