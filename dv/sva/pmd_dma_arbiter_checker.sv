// DMA read channel checker

module pmd_dma_arbiter_checker (
    input logic clk,
    input logic rst_n,

    input logic                           arvalid,
    input logic                           arready,
    input logic [  pmd_pkg::AXI_ID_W-1:0] arid,
    input logic [pmd_pkg::AXI_ADDR_W-1:0] araddr,
    input logic [                    7:0] arlen,
    input logic                           rvalid,
    input logic                           rready,
    input logic [  pmd_pkg::AXI_ID_W-1:0] rid,
    input logic                           rlast,
    input logic                           ring_r_valid,
    input logic                           ring_r_last,
    input logic                           data_r_valid
);

  import pmd_pkg::*;

  logic ring_open;

  // Track the descriptor read on the bus, from its address to its last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_open <= 1'b0;
    end else if (arvalid && arready && arid == AXI_ID_RING) begin
      ring_open <= 1'b1;
    end else if (rvalid && rready && rid == AXI_ID_RING && rlast) begin
      ring_open <= 1'b0;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || $time == 0);

  // Reset behaviour
  a_no_arvalid_in_reset :
  assert property (@(posedge clk) disable iff ($time == 0) !rst_n |-> !arvalid)
  else $error("arvalid in reset");

  a_rready_in_reset :
  assert property (@(posedge clk) disable iff ($time == 0) !rst_n |-> !rready)
  else $error("rready in reset");

  a_rready_high :
  assert property (rready)
  else $error("rready low out of reset");

  // Address held until taken
  a_ar_held :
  assert property (arvalid && !arready |=> arvalid && $stable(
      arid
  ) && $stable(
      araddr
  ) && $stable(
      arlen
  ))
  else $error("read address changed before it was taken");

  a_ar_legal :
  assert property (arvalid |-> araddr[3:0] == '0 && arlen < 8'(AXI_BURST_MAX) &&
      (araddr[11:4] + 9'(arlen)) < 9'd256)
  else
    $error(
        "read burst at %h of %0d beats is unaligned, too long or crosses 4 KB", araddr, arlen + 1
    );

  // At most one descriptor read in flight
  a_one_descriptor_read :
  assert property (arvalid && arid == AXI_ID_RING |-> !ring_open)
  else $error("second descriptor read issued while one is in flight");

  // Routed data goes to one unit
  a_route_one :
  assert property (!(ring_r_valid && data_r_valid))
  else $error("read beat routed to both units");

  c_ring_last :
  cover property (ring_r_valid && ring_r_last);

endmodule
