// Layout load chain

module pmd_load_chain_syn #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned LOAD_W = 8
) (
    input  logic              clk,
    input  logic [LOAD_W-1:0] load_data,
    output logic [ WIDTH-1:0] chain
);

  // Shift the load word in, one word a cycle
  if (WIDTH > LOAD_W) begin : g_shift
    always_ff @(posedge clk) begin
      chain <= {chain[WIDTH-LOAD_W-1:0], load_data};
    end
  end else begin : g_load
    always_ff @(posedge clk) begin
      chain <= load_data[WIDTH-1:0];
    end
  end

endmodule
