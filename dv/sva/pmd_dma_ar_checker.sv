// DMA read request checker

module pmd_dma_ar_checker
  import pmd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ar_valid,
    input logic                  ar_ready,
    input logic [AXI_ADDR_W-1:0] ar_addr,
    input logic [           7:0] ar_len
);

  localparam int unsigned BEAT_SHIFT = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned PAGE_SHIFT = $clog2(AXI_BOUNDARY_BYTES);

  logic                  reset_seen;
  logic                  checking;

  // Request offered last cycle and not taken
  logic                  held;
  logic [AXI_ADDR_W-1:0] held_addr;
  logic [           7:0] held_len;

  // Check expressions, one per property
  logic                  held_ok;
  logic                  length_ok;
  logic                  aligned_ok;
  logic                  page_ok;

  // Check only once a reset has been seen, since flops start random in simulation
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checking = rst_n && reset_seen;

  always_ff @(posedge clk) begin
    held      <= rst_n && ar_valid && !ar_ready;
    held_addr <= ar_addr;
    held_len  <= ar_len;
  end

  assign held_ok = !held || ar_valid && ar_addr == held_addr && ar_len == held_len;
  assign length_ok = !ar_valid || 32'(ar_len) < AXI_BURST_MAX;
  assign aligned_ok = !ar_valid || ar_addr[BEAT_SHIFT-1:0] == '0;
  assign page_ok = !ar_valid ||
      32'(ar_addr[PAGE_SHIFT-1:0]) + (32'(ar_len) + 1) * AXI_BEAT_BYTES <= AXI_BOUNDARY_BYTES;

  // Valid held until ready, request stable
  a_ar_held :
  assert property (@(posedge clk) !checking || held_ok)
  else $error("read request withdrawn or changed before ready");

  // Burst shape and the 4 KB rule
  a_ar_length :
  assert property (@(posedge clk) !checking || length_ok)
  else $error("read burst of %0d beats", 32'(ar_len) + 1);

  a_ar_aligned :
  assert property (@(posedge clk) !checking || aligned_ok)
  else $error("read burst at %h not on a beat", ar_addr);

  a_ar_page :
  assert property (@(posedge clk) !checking || page_ok)
  else $error("read burst at %h of %0d beats crosses 4 KB", ar_addr, 32'(ar_len) + 1);

  c_ar_wait :
  cover property (@(posedge clk) checking && held && !ar_ready);

  c_ar_page_end :
  cover property (@(posedge clk) checking && ar_valid &&
                  32'(ar_addr[PAGE_SHIFT-1:0]) + (32'(ar_len) + 1) * AXI_BEAT_BYTES ==
                  AXI_BOUNDARY_BYTES);

endmodule
