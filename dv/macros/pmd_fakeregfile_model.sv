// 1R1W fakeregfile behaviour

module pmd_fakeregfile_model #(
    parameter int unsigned WORDS = 32,
    parameter int unsigned BITS = 46,
    localparam int unsigned ADDRESS_WIDTH = $clog2(WORDS)
) (
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [ADDRESS_WIDTH-1:0] waddr_in,
    input  logic [         BITS-1:0] wdata_in,
    input  logic [         BITS-1:0] wmask_in,
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [ADDRESS_WIDTH-1:0] raddr_in,
    output logic [         BITS-1:0] rdata_out
);

  logic [BITS-1:0] memory[WORDS];

  // Write the bits whose mask bit is set
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end
  end

  // A read that meets a write to the same word on a shared clock returns the
  // old word. The Liberty view does not state this, so the model follows the
  // flop mapping of pmd_ram_1r1w.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule
