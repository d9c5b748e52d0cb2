// K-best row store behind the clock gate, layout wrapper

module pmd_kbest_rows_gate_syn
  import pmd_pkg::*;
#(
    parameter  int unsigned NT_MAX     = NT_MAX_HS,
    localparam int unsigned PIVOT_SQ_W = 2 * KB_R_W - 1,
    localparam int unsigned ROW_WORD_W = 2 * NT_MAX * KB_R_W + PIVOT_SQ_W
) (
    input logic clk,
    input logic rst_n,

    // Events from the neighbouring units and the register file
    input logic re_issue,
    input logic llr_valid,
    input logic group_take,
    input logic force_enable,

    // Information broadcast, in and retimed
    input  logic              info_valid,
    input  logic [ CTX_W-1:0] info_ctx,
    input  logic [   K_W-1:0] info_k,
    input  logic [NT_MAX-1:0] info_zero_layer,
    output logic              retimed_valid,
    output logic [ CTX_W-1:0] retimed_ctx,
    output logic [   K_W-1:0] retimed_k,
    output logic [NT_MAX-1:0] retimed_zero_layer,

    // Parameter broadcast, the tree row of layer 0
    input logic                          param_valid,
    input logic                          param_kbest,
    input logic [ CTX_W-1:0]             param_ctx,
    input logic [NT_MAX-1:0][KB_R_W-1:0] row_re,
    input logic [NT_MAX-1:0][KB_R_W-1:0] row_im,

    // Row read, as the level above requests it
    input  logic                  read_enable,
    input  logic [     CTX_W-1:0] read_ctx,
    output logic [ROW_WORD_W-1:0] read_row
);

  logic                         held_rst_n;
  logic                         held_read_enable;
  logic        [     CTX_W-1:0] held_read_ctx;
  logic                         gated_read_enable;
  logic        [     CTX_W-1:0] gated_read_ctx;
  logic        [ROW_WORD_W-1:0] read_word;
  logic        [ROW_WORD_W-1:0] gated_read_word;
  logic        [ROW_WORD_W-1:0] write_word;
  logic        [PIVOT_SQ_W-1:0] pivot_sq;
  logic                         kbest_broadcast;
  logic                         kbest_store;
  logic        [     CTX_W-1:0] held_param_ctx;
  logic signed [    KB_R_W-1:0] kb_r_re           [NT_MAX];
  logic signed [    KB_R_W-1:0] kb_r_im           [NT_MAX];
  logic                         gated_clk;

  // Register the reset and the read request on the free-running clock
  always_ff @(posedge clk) begin
    held_rst_n       <= rst_n;
    held_read_enable <= read_enable;
    held_read_ctx    <= read_ctx;
  end

  // Open the gate for a K-best broadcast, as the core does
  assign kbest_broadcast = param_valid && param_kbest;

  pmd_gate_domain_syn #(
      .NT_MAX(NT_MAX)
  ) u_gate_domain (
      .clk               (clk),
      .rst_n             (held_rst_n),
      .re_issue          (re_issue),
      .llr_valid         (llr_valid),
      .group_take        (group_take),
      .group_param       (kbest_broadcast),
      .force_enable      (force_enable),
      .info_valid        (info_valid),
      .info_ctx          (info_ctx),
      .info_k            (info_k),
      .info_zero_layer   (info_zero_layer),
      .retimed_valid     (retimed_valid),
      .retimed_ctx       (retimed_ctx),
      .retimed_k         (retimed_k),
      .retimed_zero_layer(retimed_zero_layer),
      .gated_clk         (gated_clk)
  );

  // Register the broadcast, as the R inversion drives it
  // The K-best store bit is a flop of its own, apart from the gate's valid, and is set on every
  // broadcast, so the store is written whenever the gated clock runs, as in pmd_kbest.
  always_ff @(posedge clk) begin
    if (!held_rst_n) begin
      kbest_store <= 1'b0;
    end else begin
      kbest_store <= param_valid;
    end
    held_param_ctx <= param_ctx;
    for (int column = 0; column < NT_MAX; column++) begin
      kb_r_re[column] <= row_re[column];
      kb_r_im[column] <= row_im[column];
    end
  end

  // Square the pivot and pack the row of layer 0, as the K-best search does
  always_comb begin
    pivot_sq = PIVOT_SQ_W'(kb_r_re[0] * kb_r_re[0]);
    for (int entry = 0; entry < NT_MAX; entry++) begin
      write_word[entry*KB_R_W+:KB_R_W] = kb_r_re[entry];
      write_word[(NT_MAX+entry)*KB_R_W+:KB_R_W] = kb_r_im[entry];
    end
    write_word[ROW_WORD_W-1-:PIVOT_SQ_W] = pivot_sq;
  end

  // Launch the read request on the gated clock, as the level above does
  always_ff @(posedge gated_clk) begin
    if (!held_rst_n) begin
      gated_read_enable <= 1'b0;
    end else begin
      gated_read_enable <= held_read_enable;
    end
    gated_read_ctx <= held_read_ctx;
  end

  pmd_ram_1r1w #(
      .DEPTH(CTX),
      .WIDTH(ROW_WORD_W)
  ) u_row_store (
      .clk          (gated_clk),
      .write_enable (kbest_store),
      .write_address(held_param_ctx),
      .write_data   (write_word),
      .read_enable  (gated_read_enable),
      .read_address (gated_read_ctx),
      .read_data    (read_word)
  );

  // Register the row on the gated clock, as the level does, then on the free-running clock
  always_ff @(posedge gated_clk) begin
    gated_read_word <= read_word;
  end

  always_ff @(posedge clk) begin
    read_row <= gated_read_word;
  end

endmodule
