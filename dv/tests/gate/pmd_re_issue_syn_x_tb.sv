// RE issue reset from X

`timescale 1ns / 1ps

module pmd_re_issue_syn_x_tb
  import pmd_pkg::*;
;

  localparam int unsigned IDLE_CYCLES = 200;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     re_valid;
  logic                     abort_issue_end_valid;
  logic        [RE_BUF_W:0] rebuf_read_pointer;

  int unsigned              reset_cycles;
  int unsigned              cycle = 0;
  int unsigned              unknown = 0;
  string                    trace_file;
  int                       trace = 0;

  pmd_re_issue_syn u_re_issue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rebuf_write_enable   (1'b0),
      .rebuf_write_address  ('0),
      .rebuf_write_lane     ('0),
      .rebuf_write_data     ('0),
      .rebuf_read_pointer   (rebuf_read_pointer),
      .info_valid           (1'b0),
      .info_ctx             ('0),
      .info_slot            ('0),
      .info_malformed       (1'b0),
      .info_modulation      ('0),
      .info_k               ('0),
      .info_re_count        ('0),
      .info_exponent        ('0),
      .param_valid          (1'b0),
      .param_ctx            ('0),
      .param_kbest          (1'b0),
      .release_rob_free     (1'b1),
      .abort_job_aborted    ('0),
      .abort_issue_end_valid(abort_issue_end_valid),
      .abort_issue_end_ctx  (),
      .abort_issue_end_count(),
      .re_valid             (re_valid),
      .re_tag               (),
      .re_y_re              (),
      .re_y_im              ()
  );

  always #5 clk = ~clk;

  // Report every control output that is not 0 or 1, 3 ns after each falling edge
  always @(negedge clk) begin
    #3;
    if (trace != 0) begin
      $fdisplay(trace, "%0t %b %b %b %b", $time, rst_n, re_valid, abort_issue_end_valid,
                rebuf_read_pointer);
    end
    if (rst_n) begin
      cycle++;
      if (re_valid !== 1'b0 && re_valid !== 1'b1) begin
        $display("reset_x: re_valid is %b in cycle %0d after reset", re_valid, cycle);
        unknown++;
      end
      if (abort_issue_end_valid !== 1'b0 && abort_issue_end_valid !== 1'b1) begin
        $display("reset_x: abort_issue_end_valid is %b in cycle %0d after reset",
                 abort_issue_end_valid, cycle);
        unknown++;
      end
      if ((^rebuf_read_pointer) === 1'bx) begin
        $display("reset_x: rebuf_read_pointer is %b in cycle %0d after reset", rebuf_read_pointer,
                 cycle);
        unknown++;
      end
    end
  end

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;

    // Leave reset deasserted when no cycles are asked for, to compare how two sets of
    // cell models carry X through a design that was never reset
    if (reset_cycles == 0) rst_n = 1'b1;

    // Write every control output in every cycle on request
    if ($value$plusargs("trace=%s", trace_file)) trace = $fopen(trace_file, "w");

    // Hold reset from time zero for reset_cycles rising edges, then idle
    $display("reset_x: rst_n low for %0d cycles", reset_cycles);
    repeat (reset_cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (IDLE_CYCLES) @(negedge clk);
    #5;

    if (unknown != 0) begin
      $display("reset_x: FAIL, %0d unknown control values in %0d cycles", unknown, cycle);
      $fatal(1);
    end
    $display("reset_x: PASS, every control output known for %0d cycles after reset", cycle);
    $finish;
  end

endmodule
