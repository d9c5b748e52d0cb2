// Handset top testbench

module pmd_top_hs_tb
  import pmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    input  logic              ch_tvalid,
    output logic              ch_tready,
    input  logic [AXIS_W-1:0] ch_tdata,
    input  logic              ch_tlast,

    input  logic              re_tvalid,
    output logic              re_tready,
    input  logic [AXIS_W-1:0] re_tdata,
    input  logic              re_tlast,

    output logic              llr_tvalid,
    input  logic              llr_tready,
    output logic [AXIS_W-1:0] llr_tdata,
    output logic              llr_tlast,
    output logic              llr_tuser,

    output logic irq
);

  // Hold the block in reset from time zero until the test has driven rst_n low for a
  // clock edge. The simulator evaluates the design once before the test can drive any
  // port, and with a random rst_n the bound checkers would judge that random state.
  logic powered = 1'b0;
  logic top_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) powered <= 1'b1;
  end

  assign top_rst_n = rst_n && powered;

  pmd_top_hs u_top (
      .clk       (clk),
      .rst_n     (top_rst_n),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .ch_tvalid (ch_tvalid),
      .ch_tready (ch_tready),
      .ch_tdata  (ch_tdata),
      .ch_tlast  (ch_tlast),
      .re_tvalid (re_tvalid),
      .re_tready (re_tready),
      .re_tdata  (re_tdata),
      .re_tlast  (re_tlast),
      .llr_tvalid(llr_tvalid),
      .llr_tready(llr_tready),
      .llr_tdata (llr_tdata),
      .llr_tlast (llr_tlast),
      .llr_tuser (llr_tuser),
      .irq       (irq)
  );

endmodule
