// One-port fakeram behaviour

module pmd_fakeram_model #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned BITS = 32,
    localparam int unsigned ADDRESS_WIDTH = $clog2(WORDS)
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [ADDRESS_WIDTH-1:0] addr_in,
    input  logic [         BITS-1:0] wd_in,
    output logic [         BITS-1:0] rd_out
);

  logic [BITS-1:0] memory[WORDS];

  // The Liberty view leaves the output during a write open. The model returns
  // the old word, as the flop mapping of pmd_ram_sp does.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory[addr_in] <= wd_in;
      end
      rd_out <= memory[addr_in];
    end
  end

endmodule
