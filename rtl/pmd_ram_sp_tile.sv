// One-port RAM macro tile

module pmd_ram_sp_tile #(
    parameter int unsigned WORDS = 32,
    parameter int unsigned BITS = 46,
    localparam int unsigned ADDRESS_WIDTH = $clog2(WORDS)
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] address,
    input  logic [         BITS-1:0] write_data,
    output logic [         BITS-1:0] read_data
);

  if (WORDS == 64 && BITS == 21) begin : g_fakeram7_64x21
    fakeram7_64x21 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (WORDS == 64 && BITS == 25) begin : g_fakeram7_64x25
    fakeram7_64x25 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (WORDS == 64 && BITS == 28) begin : g_fakeram7_64x28
    fakeram7_64x28 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (WORDS == 64 && BITS == 256) begin : g_fakeram7_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (WORDS == 128 && BITS == 64) begin : g_fakeram7_128x64
    fakeram7_128x64 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (WORDS == 256 && BITS == 32) begin : g_fakeram7_256x32
    fakeram7_256x32 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (WORDS == 256 && BITS == 34) begin : g_fakeram7_256x34
    fakeram7_256x34 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (WORDS == 256 && BITS == 256) begin : g_fakeram7_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (WORDS == 2048 && BITS == 39) begin : g_fakeram7_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (WORDS == 32 && BITS == 46) begin : g_fakeram_32x46
    fakeram_32x46 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (WORDS == 64 && BITS == 20) begin : g_fakeram_64x20
    fakeram_64x20 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (WORDS == 64 && BITS == 22) begin : g_fakeram_64x22
    fakeram_64x22 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (WORDS == 256 && BITS == 64) begin : g_fakeram_256x64
    fakeram_256x64 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (WORDS == 256 && BITS == 128) begin : g_fakeram_256x128
    fakeram_256x128 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (WORDS == 512 && BITS == 8) begin : g_fakeram_512x8
    fakeram_512x8 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else begin : g_unknown
    $error("no fakeram macro of %0d words by %0d bits", WORDS, BITS);
  end

endmodule
