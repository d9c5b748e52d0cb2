// Handset reset from X

`timescale 1ns / 1ps

module pmd_top_hs_x_tb
  import pmd_pkg::*;
;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    psel = 1'b0;
  logic                    penable = 1'b0;
  logic                    pwrite = 1'b0;
  logic [  APB_ADDR_W-1:0] paddr = '0;
  logic [  APB_DATA_W-1:0] pwdata = '0;
  logic [APB_DATA_W/8-1:0] pstrb = '0;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    ch_tready;
  logic                    re_tready;
  logic                    llr_tvalid;
  logic [      AXIS_W-1:0] llr_tdata;
  logic                    llr_tlast;
  logic                    llr_tuser;
  logic                    irq;

  localparam int unsigned CONTROLS = 6;
  logic [CONTROLS-1:0] controls;
  string names[CONTROLS] = '{"pready", "pslverr", "ch_tready", "re_tready", "llr_tvalid", "irq"};

  assign controls = {pready, pslverr, ch_tready, re_tready, llr_tvalid, irq};

  pmd_top_hs u_top (
      .clk       (clk),
      .rst_n     (rst_n),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (3'b000),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .ch_tvalid (1'b0),
      .ch_tready (ch_tready),
      .ch_tdata  ('0),
      .ch_tlast  (1'b0),
      .re_tvalid (1'b0),
      .re_tready (re_tready),
      .re_tdata  ('0),
      .re_tlast  (1'b0),
      .llr_tvalid(llr_tvalid),
      .llr_tready(1'b1),
      .llr_tdata (llr_tdata),
      .llr_tlast (llr_tlast),
      .llr_tuser (llr_tuser),
      .irq       (irq)
  );

  // Write the outputs of one cycle to the trace
  task automatic write_trace(int file);
    $fdisplay(file, "%0t %b %b %b %b %b %b %b %b %b %b %h", $time, rst_n, pready, pslverr,
              ch_tready, re_tready, llr_tvalid, llr_tlast, llr_tuser, irq, prdata, llr_tdata);
  endtask

  // Run reset, idle cycles and the APB accesses on controls, names and write_trace
  `include "pmd_top_x_bench.svh"

endmodule
