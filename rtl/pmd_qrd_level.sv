// QRD tree level of real Givens rotations

module pmd_qrd_level
  import pmd_pkg::*;
#(
    parameter int unsigned PAIRS = 1,
    parameter bit TAIL = 1'b0,
    parameter int unsigned TAG_W = 1,
    parameter int unsigned INDEX_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic                        in_valid,
    input logic        [  INDEX_W-1:0] in_index,
    input logic                        in_pivot,
    input logic signed [QR_WORK_W-1:0] in_re,
    input logic signed [QR_WORK_W-1:0] in_im,
    input logic        [    TAG_W-1:0] in_tag,

    input logic signed [QR_WORK_W-1:0] tail_re,
    input logic signed [QR_WORK_W-1:0] tail_im,

    output logic                        out_valid,
    output logic        [  INDEX_W-1:0] out_index,
    output logic                        out_pivot,
    output logic signed [QR_WORK_W-1:0] out_re,
    output logic signed [QR_WORK_W-1:0] out_im,
    output logic        [    TAG_W-1:0] out_tag,

    output logic                        done_valid,
    output logic        [  INDEX_W-1:0] done_pair,
    output logic signed [QR_WORK_W-1:0] done_re,
    output logic signed [QR_WORK_W-1:0] done_im,
    output logic        [    TAG_W-1:0] done_tag
);

  localparam int unsigned VECTOR_W = (PAIRS > 1) ? $clog2(PAIRS) : 1;
  localparam int unsigned LANE_TAG_W = TAG_W + 2;

  logic signed [ QR_WORK_W-1:0] held_re;
  logic signed [ QR_WORK_W-1:0] held_im;
  logic                         pair_load;
  logic        [  VECTOR_W-1:0] pair_slot;
  logic                         pair_pivot;
  logic        [     TAG_W-1:0] pair_tag;
  logic signed [ QR_WORK_W-1:0] pair_a_re;
  logic signed [ QR_WORK_W-1:0] pair_a_im;
  logic signed [ QR_WORK_W-1:0] pair_b_re;
  logic signed [ QR_WORK_W-1:0] pair_b_im;
  logic                         issue_re;
  logic                         issue_im;

  logic                         lane_valid;
  logic        [  VECTOR_W-1:0] lane_slot;
  logic signed [ QR_WORK_W-1:0] lane_x;
  logic signed [ QR_WORK_W-1:0] lane_y;
  logic        [LANE_TAG_W-1:0] lane_tag;
  logic                         lane_pivot;
  logic                         lane_second;
  logic signed [ QR_WORK_W-1:0] first_x;
  logic signed [ QR_WORK_W-1:0] first_y;

  // Hold the first row of a pair
  always_ff @(posedge clk) begin
    if (in_valid && !in_index[0]) begin
      held_re <= in_re;
      held_im <= in_im;
    end
  end

  // Load a pair when its second row arrives
  assign pair_load = in_valid && (TAIL || in_index[0]);

  always_ff @(posedge clk) begin
    if (pair_load) begin
      pair_slot  <= TAIL ? '0 : VECTOR_W'(in_index >> 1);
      pair_pivot <= in_pivot;
      pair_tag   <= in_tag;
      pair_a_re  <= TAIL ? in_re : held_re;
      pair_a_im  <= TAIL ? in_im : held_im;
      pair_b_re  <= TAIL ? tail_re : in_re;
      pair_b_im  <= TAIL ? tail_im : in_im;
    end
  end

  // Issue the real parts, then the imaginary parts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_re <= 1'b0;
      issue_im <= 1'b0;
    end else begin
      issue_re <= pair_load;
      issue_im <= issue_re;
    end
  end

  pmd_cordic #(
      .VECTORS(PAIRS),
      .TAG_W  (LANE_TAG_W)
  ) u_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (issue_re || issue_im),
      .in_vectoring(issue_re && pair_pivot),
      .in_slot     (pair_slot),
      .in_x        (issue_re ? pair_a_re : pair_a_im),
      .in_y        (issue_re ? pair_b_re : pair_b_im),
      .in_tag      ({pair_tag, pair_pivot, issue_im}),
      .out_valid   (lane_valid),
      .out_slot    (lane_slot),
      .out_x       (lane_x),
      .out_y       (lane_y),
      .out_tag     (lane_tag)
  );

  assign lane_second = lane_tag[0];
  assign lane_pivot  = lane_tag[1];

  // Keep the real results until the imaginary ones follow
  always_ff @(posedge clk) begin
    if (lane_valid && !lane_second) begin
      first_x <= lane_x;
      first_y <= lane_y;
    end
  end

  // Surviving row goes on, the other row is finished
  assign out_valid = lane_valid && lane_second;
  assign out_index = INDEX_W'(lane_slot);
  assign out_pivot = lane_pivot;
  assign out_re = first_x;
  assign out_im = lane_x;
  assign out_tag = lane_tag[LANE_TAG_W-1:2];

  assign done_valid = lane_valid && lane_second;
  assign done_pair = INDEX_W'(lane_slot);
  assign done_re = first_y;
  assign done_im = lane_y;
  assign done_tag = lane_tag[LANE_TAG_W-1:2];

endmodule
