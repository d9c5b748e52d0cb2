// QRD tree level layout wrapper

module pmd_qrd_level_syn
  import pmd_pkg::*;
#(
    parameter int unsigned NR = NR_HS,
    parameter int unsigned NT_MAX = NT_MAX_HS,
    parameter int unsigned GROUP_SLOTS = 16,
    parameter int unsigned LEVEL = 1,
    localparam int unsigned TREE_LEVELS = $clog2(NR) + 1,
    localparam bit TAIL = LEVEL == TREE_LEVELS,
    localparam int unsigned PAIRS = TAIL ? 1 : NR >> LEVEL,
    localparam int unsigned INDEX_W = $clog2(NR + 1),
    localparam int unsigned TAG_W = $clog2(GROUP_SLOTS) + $clog2(NT_MAX + NR) + 2
) (
    input logic clk,
    input logic rst_n,

    // Rows from the level above
    input logic                        in_valid,
    input logic        [  INDEX_W-1:0] in_index,
    input logic                        in_pivot,
    input logic signed [QR_WORK_W-1:0] in_re,
    input logic signed [QR_WORK_W-1:0] in_im,
    input logic        [    TAG_W-1:0] in_tag,
    input logic signed [QR_WORK_W-1:0] tail_re,
    input logic signed [QR_WORK_W-1:0] tail_im,

    // Surviving rows
    output logic                        out_valid,
    output logic        [  INDEX_W-1:0] out_index,
    output logic                        out_pivot,
    output logic signed [QR_WORK_W-1:0] out_re,
    output logic signed [QR_WORK_W-1:0] out_im,
    output logic        [    TAG_W-1:0] out_tag,

    // Finished rows
    output logic                        done_valid,
    output logic        [  INDEX_W-1:0] done_pair,
    output logic signed [QR_WORK_W-1:0] done_re,
    output logic signed [QR_WORK_W-1:0] done_im,
    output logic        [    TAG_W-1:0] done_tag
);

  logic                        held_valid;
  logic        [  INDEX_W-1:0] held_index;
  logic                        held_pivot;
  logic signed [QR_WORK_W-1:0] held_re;
  logic signed [QR_WORK_W-1:0] held_im;
  logic        [    TAG_W-1:0] held_tag;
  logic signed [QR_WORK_W-1:0] held_tail_re;
  logic signed [QR_WORK_W-1:0] held_tail_im;

  logic                        level_out_valid;
  logic        [  INDEX_W-1:0] level_out_index;
  logic                        level_out_pivot;
  logic signed [QR_WORK_W-1:0] level_out_re;
  logic signed [QR_WORK_W-1:0] level_out_im;
  logic        [    TAG_W-1:0] level_out_tag;
  logic                        level_done_valid;
  logic        [  INDEX_W-1:0] level_done_pair;
  logic signed [QR_WORK_W-1:0] level_done_re;
  logic signed [QR_WORK_W-1:0] level_done_im;
  logic        [    TAG_W-1:0] level_done_tag;

  // Register the inputs, as the level above and the tail store drive them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= in_valid;
    end
    held_index   <= in_index;
    held_pivot   <= in_pivot;
    held_re      <= in_re;
    held_im      <= in_im;
    held_tag     <= in_tag;
    held_tail_re <= tail_re;
    held_tail_im <= tail_im;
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
      .in_index  (held_index),
      .in_pivot  (held_pivot),
      .in_re     (held_re),
      .in_im     (held_im),
      .in_tag    (held_tag),
      .tail_re   (held_tail_re),
      .tail_im   (held_tail_im),
      .out_valid (level_out_valid),
      .out_index (level_out_index),
      .out_pivot (level_out_pivot),
      .out_re    (level_out_re),
      .out_im    (level_out_im),
      .out_tag   (level_out_tag),
      .done_valid(level_done_valid),
      .done_pair (level_done_pair),
      .done_re   (level_done_re),
      .done_im   (level_done_im),
      .done_tag  (level_done_tag)
  );

  // Register the outputs, as the next level and the column buffers take them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      out_valid  <= level_out_valid;
      done_valid <= level_done_valid;
    end
    out_index <= level_out_index;
    out_pivot <= level_out_pivot;
    out_re    <= level_out_re;
    out_im    <= level_out_im;
    out_tag   <= level_out_tag;
    done_pair <= level_done_pair;
    done_re   <= level_done_re;
    done_im   <= level_done_im;
    done_tag  <= level_done_tag;
  end

endmodule
