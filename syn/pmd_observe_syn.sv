// Layout output fold

module pmd_observe_syn #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned OBSERVE_W = 8,
    parameter bit CAPTURE = 1'b1
) (
    input  logic                 clk,
    input  logic [    WIDTH-1:0] bits,
    output logic [OBSERVE_W-1:0] observe
);

  localparam int unsigned FOLD_GROUP = 16;
  localparam int unsigned FOLDS = (WIDTH + OBSERVE_W - 1) / OBSERVE_W;
  localparam int unsigned PARTIALS = (FOLDS + FOLD_GROUP - 1) / FOLD_GROUP;
  localparam int unsigned PADDED_W = PARTIALS * FOLD_GROUP * OBSERVE_W;

  logic [    WIDTH-1:0]                                taken;
  logic [ PARTIALS-1:0][FOLD_GROUP-1:0][OBSERVE_W-1:0] padded;
  logic [OBSERVE_W-1:0]                                folded       [PARTIALS];
  logic [OBSERVE_W-1:0]                                partial      [PARTIALS];
  logic [OBSERVE_W-1:0]                                observe_next;

  // Take the bits into flops, unless they already leave flops of the unit
  if (CAPTURE) begin : g_capture
    always_ff @(posedge clk) begin
      taken <= bits;
    end
  end else begin : g_direct
    assign taken = bits;
  end

  // Fold every bit onto the pins in two registered steps
  assign padded = PADDED_W'(taken);

  always_comb begin
    for (int index = 0; index < PARTIALS; index++) begin
      folded[index] = '0;
      for (int fold = 0; fold < FOLD_GROUP; fold++) begin
        folded[index] ^= padded[index][fold];
      end
    end
  end

  always_comb begin
    observe_next = '0;
    for (int index = 0; index < PARTIALS; index++) begin
      observe_next ^= partial[index];
    end
  end

  always_ff @(posedge clk) begin
    partial <= folded;
    observe <= observe_next;
  end

endmodule
