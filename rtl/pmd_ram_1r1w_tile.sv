// Register file macro tile

module pmd_ram_1r1w_tile #(
    parameter int unsigned WORDS = 32,
    parameter int unsigned BITS = 46,
    localparam int unsigned ADDRESS_WIDTH = $clog2(WORDS)
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [         BITS-1:0] write_data,
    input  logic                     read_enable,
    input  logic [ADDRESS_WIDTH-1:0] read_address,
    output logic [         BITS-1:0] read_data
);

  // Write every bit, the wrapper has no byte enables
  localparam logic [BITS-1:0] FULL_MASK = '1;

  if (WORDS == 32 && BITS == 46) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .wclk     (clk),
        .wen_in   (write_enable),
        .waddr_in (write_address),
        .wdata_in (write_data),
        .wmask_in (FULL_MASK),
        .rclk     (clk),
        .ren_in   (read_enable),
        .raddr_in (read_address),
        .rdata_out(read_data)
    );
  end else if (WORDS == 64 && BITS == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .wclk     (clk),
        .wen_in   (write_enable),
        .waddr_in (write_address),
        .wdata_in (write_data),
        .wmask_in (FULL_MASK),
        .rclk     (clk),
        .ren_in   (read_enable),
        .raddr_in (read_address),
        .rdata_out(read_data)
    );
  end else if (WORDS == 128 && BITS == 64) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .wclk     (clk),
        .wen_in   (write_enable),
        .waddr_in (write_address),
        .wdata_in (write_data),
        .wmask_in (FULL_MASK),
        .rclk     (clk),
        .ren_in   (read_enable),
        .raddr_in (read_address),
        .rdata_out(read_data)
    );
  end else begin : g_unknown
    $error("no fakeregfile macro of %0d words by %0d bits", WORDS, BITS);
  end

endmodule
