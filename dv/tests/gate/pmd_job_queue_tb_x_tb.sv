// Register file and job queue reset from X

`timescale 1ns / 1ps

module pmd_job_queue_tb_x_tb
  import pmd_pkg::*;
;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      psel = 1'b0;
  logic                      penable = 1'b0;
  logic                      pwrite = 1'b0;
  logic [    APB_ADDR_W-1:0] paddr = '0;
  logic [    APB_DATA_W-1:0] pwdata = '0;
  logic [               3:0] pstrb = '0;
  logic [    APB_DATA_W-1:0] prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      irq;
  logic                      start_valid;
  logic [ $bits(desc_t)-1:0] start_desc;
  logic [        SLOT_W-1:0] start_slot;
  logic                      start_placeholder;
  logic [         SLOTS-1:0] pending_valid;
  logic [SLOTS*JOB_ID_W-1:0] pending_id;
  logic                      job_abort_valid;
  logic [        SLOT_W-1:0] job_abort_slot;
  logic                      fault_valid;
  logic [               3:0] fault_code;
  logic [      JOB_ID_W-1:0] fault_job_id;
  logic                      completion_push;

  localparam int unsigned CONTROLS = 11;
  logic [CONTROLS-1:0] controls;
  string names[CONTROLS] = '{
      "pready",
      "pslverr",
      "irq",
      "start_valid",
      "pending_valid[3]",
      "pending_valid[2]",
      "pending_valid[1]",
      "pending_valid[0]",
      "job_abort_valid",
      "fault_valid",
      "completion_push"
  };

  assign controls = {
    pready, pslverr, irq, start_valid, pending_valid, job_abort_valid, fault_valid, completion_push
  };

  // The netlist's parameters are those of its synthesis (SYNTH_PARAMS)
  pmd_job_queue_tb u_top (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (3'b000),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .start_valid      (start_valid),
      .start_ready      (1'b0),
      .start_desc       (start_desc),
      .start_slot       (start_slot),
      .start_placeholder(start_placeholder),
      .pending_valid    (pending_valid),
      .pending_id       (pending_id),
      .done_valid       (1'b0),
      .done_slot        ('0),
      .done_cut         (1'b0),
      .slot_busy        ('0),
      .last_offered     (1'b0),
      .last_offered_slot('0),
      .job_abort_valid  (job_abort_valid),
      .job_abort_slot   (job_abort_slot),
      .status_valid     (1'b0),
      .status_slot      ('0),
      .status_code      ('0),
      .status_job_last  (1'b0),
      .status_kbest     (1'b0),
      .status_re_count  ('0),
      .status_pending   ('0),
      .fault_valid      (fault_valid),
      .fault_code       (fault_code),
      .fault_job_id     (fault_job_id),
      .completion_push  (completion_push)
  );

  // Write the outputs of one cycle to the trace
  task automatic write_trace(int file);
    $fdisplay(file, "%0t %b %b %b %b %b %b %b %b %b %b %h", $time, rst_n, pready, pslverr, irq,
              start_valid, pending_valid, job_abort_valid, fault_valid, completion_push, prdata,
              fault_code);
  endtask

  // Run reset, idle cycles and the APB accesses on controls, names and write_trace
  `include "pmd_top_x_bench.svh"

endmodule
