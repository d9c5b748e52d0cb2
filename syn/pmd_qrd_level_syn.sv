// QRD tree level layout wrapper

// The rows are shifted in from a narrow chain and the outputs are folded onto a few pins
// (pmd_load_chain_syn and pmd_observe_syn), so the pin count stays the same at the CPE's
// size. The chain and the fold are not part of the design.

module pmd_qrd_level_syn
  import pmd_pkg::*;
#(
    parameter int unsigned NR = NR_HS,
    parameter int unsigned NT_MAX = NT_MAX_HS,
    parameter int unsigned GROUP_SLOTS = 16,
    parameter int unsigned LEVEL = 1,
    parameter int unsigned LOAD_W = 8,
    parameter int unsigned OBSERVE_W = 8,
    localparam int unsigned TREE_LEVELS = $clog2(NR) + 1,
    localparam bit TAIL = LEVEL == TREE_LEVELS,
    localparam int unsigned PAIRS = TAIL ? 1 : NR >> LEVEL,
    localparam int unsigned INDEX_W = $clog2(NR + 1),
    localparam int unsigned TAG_W = $clog2(GROUP_SLOTS) + $clog2(NT_MAX + NR) + 2
) (
    input logic clk,
    input logic rst_n,

    // Row handshake from the level above
    input logic in_valid,

    // Load chain
    input logic [LOAD_W-1:0] load_data,

    // Row handshakes to the next level and the column buffers
    output logic out_valid,
    output logic done_valid,

    // Folded outputs
    output logic [OBSERVE_W-1:0] observe
);

  // Row and held tail, as the level above and the tail store drive them
  typedef struct packed {
    logic [INDEX_W-1:0]   index;
    logic                 pivot;
    logic [QR_WORK_W-1:0] re;
    logic [QR_WORK_W-1:0] im;
    logic [TAG_W-1:0]     tag;
    logic [QR_WORK_W-1:0] tail_re;
    logic [QR_WORK_W-1:0] tail_im;
  } loaded_t;

  // Surviving and finished rows, as the next level and the column buffers take them
  typedef struct packed {
    logic [INDEX_W-1:0]   out_index;
    logic                 out_pivot;
    logic [QR_WORK_W-1:0] out_re;
    logic [QR_WORK_W-1:0] out_im;
    logic [TAG_W-1:0]     out_tag;
    logic [INDEX_W-1:0]   done_pair;
    logic [QR_WORK_W-1:0] done_re;
    logic [QR_WORK_W-1:0] done_im;
    logic [TAG_W-1:0]     done_tag;
  } observed_t;

  logic      [$bits(loaded_t)-1:0] chain;
  loaded_t                         loaded;
  logic                            held_valid;
  observed_t                       observed;
  logic                            level_out_valid;
  logic                            level_done_valid;

  // Shift the rows in
  pmd_load_chain_syn #(
      .WIDTH ($bits(loaded_t)),
      .LOAD_W(LOAD_W)
  ) u_load (
      .clk      (clk),
      .load_data(load_data),
      .chain    (chain)
  );

  assign loaded = loaded_t'(chain);

  // Register the row handshake, as the level above drives it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= in_valid;
    end
  end

  pmd_qrd_level #(
      .PAIRS  (PAIRS),
      .TAIL   (TAIL),
      .TAG_W  (TAG_W),
      .INDEX_W(INDEX_W)
  ) u_level (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (held_valid),
      .in_index  (loaded.index),
      .in_pivot  (loaded.pivot),
      .in_re     (loaded.re),
      .in_im     (loaded.im),
      .in_tag    (loaded.tag),
      .tail_re   (loaded.tail_re),
      .tail_im   (loaded.tail_im),
      .out_valid (level_out_valid),
      .out_index (observed.out_index),
      .out_pivot (observed.out_pivot),
      .out_re    (observed.out_re),
      .out_im    (observed.out_im),
      .out_tag   (observed.out_tag),
      .done_valid(level_done_valid),
      .done_pair (observed.done_pair),
      .done_re   (observed.done_re),
      .done_im   (observed.done_im),
      .done_tag  (observed.done_tag)
  );

  // Register the row handshakes, as the next level and the column buffers take them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      out_valid  <= level_out_valid;
      done_valid <= level_done_valid;
    end
  end

  // Take the rows into flops and fold them onto the pins
  pmd_observe_syn #(
      .WIDTH    ($bits(observed_t)),
      .OBSERVE_W(OBSERVE_W)
  ) u_observe (
      .clk    (clk),
      .bits   (observed),
      .observe(observe)
  );

endmodule
