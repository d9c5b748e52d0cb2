// RAM port use in reset

module pmd_ram_reset_monitor #(
    parameter int unsigned DEPTH = 64,
    localparam int unsigned ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                     clk,
    input logic                     in_reset,
    input logic                     write_enable,
    input logic [ADDRESS_WIDTH-1:0] write_address,
    input logic                     read_enable,
    input logic [ADDRESS_WIDTH-1:0] read_address
);

  int unsigned reset_edges = 0;
  int unsigned write_edges = 0;
  int unsigned read_edges = 0;
  int unsigned both_edges = 0;
  int unsigned collision_edges = 0;

  // Count the reset edges and the port use in them. The edge at time 0 is
  // skipped, as in the RAM checker.
  always @(posedge clk) begin
    if ($time != 0 && in_reset) begin
      reset_edges <= reset_edges + 1;
      if (write_enable) write_edges <= write_edges + 1;
      if (read_enable) read_edges <= read_edges + 1;
      if (read_enable && write_enable) begin
        both_edges <= both_edges + 1;
        $display("pmd_ram_reset_monitor: %m: read of word %0d, write of word %0d in reset at %0t",
                 read_address, write_address, $time);
      end
      if (read_enable && write_enable && read_address == write_address) begin
        collision_edges <= collision_edges + 1;
      end
    end
  end

  // Report every instance
  final begin
    $display(
        "pmd_ram_reset_monitor: %m: %0d reset edges, %0d writes, %0d reads, %0d both, %0d collisions",
        reset_edges, write_edges, read_edges, both_edges, collision_edges);
  end

endmodule
