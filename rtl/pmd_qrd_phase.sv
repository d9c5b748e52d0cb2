// QRD phase level, one complex vectoring per active row

module pmd_qrd_phase
  import pmd_pkg::*;
#(
    parameter int unsigned NR = 4,
    parameter int unsigned TAG_W = 1,
    localparam int unsigned ROWS = NR + 1,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,

    input logic                        load,
    input logic                        load_pivot,
    input logic signed [QR_WORK_W-1:0] load_re   [ROWS],
    input logic signed [QR_WORK_W-1:0] load_im   [ROWS],
    input logic        [    TAG_W-1:0] load_tag,

    output logic                        out_valid,
    output logic        [    ROW_W-1:0] out_row,
    output logic                        out_pivot,
    output logic signed [QR_WORK_W-1:0] out_re,
    output logic signed [QR_WORK_W-1:0] out_im,
    output logic        [    TAG_W-1:0] out_tag
);

  logic                        active;
  logic        [    ROW_W-1:0] row;
  logic                        pivot;
  logic        [    TAG_W-1:0] tag;
  logic signed [QR_WORK_W-1:0] column_re[ROWS];
  logic signed [QR_WORK_W-1:0] column_im[ROWS];
  logic        [      TAG_W:0] lane_tag;

  // Walk the rows of the loaded column
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      row    <= '0;
    end else if (load) begin
      active <= 1'b1;
      row    <= '0;
    end else if (active) begin
      active <= 32'(row) != ROWS - 1;
      row    <= row + ROW_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      pivot     <= load_pivot;
      tag       <= load_tag;
      column_re <= load_re;
      column_im <= load_im;
    end
  end

  pmd_cordic #(
      .VECTORS(ROWS),
      .TAG_W  (TAG_W + 1)
  ) u_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (active),
      .in_vectoring(pivot),
      .in_slot     (row),
      .in_x        (column_re[row]),
      .in_y        (column_im[row]),
      .in_tag      ({tag, pivot}),
      .out_valid   (out_valid),
      .out_slot    (out_row),
      .out_x       (out_re),
      .out_y       (out_im),
      .out_tag     (lane_tag)
  );

  assign out_pivot = lane_tag[0];
  assign out_tag   = lane_tag[TAG_W:1];

endmodule
