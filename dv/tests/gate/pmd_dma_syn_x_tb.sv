// DMA reset from X

`timescale 1ns / 1ps

module pmd_dma_syn_x_tb
  import pmd_pkg::*;
;

  localparam int unsigned IDLE_CYCLES = 200;
  localparam int unsigned CONTROLS = 14;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [CONTROLS-1:0] controls;
  string names[CONTROLS] = '{
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "m_axi_arvalid",
      "m_axi_rready",
      "ring_halt",
      "ring_busy",
      "ring_submit_valid",
      "flush_busy",
      "ch_tvalid",
      "re_tvalid",
      "llr_tready",
      "retired_valid",
      "fault_valid"
  };

  int unsigned reset_cycles;
  int unsigned cycle = 0;
  int unsigned unknown = 0;
  string trace_file;
  int trace = 0;

  pmd_dma_syn u_dma (
      .clk               (clk),
      .rst_n             (rst_n),
      .m_axi_awid        (),
      .m_axi_awaddr      (),
      .m_axi_awlen       (),
      .m_axi_awsize      (),
      .m_axi_awburst     (),
      .m_axi_awlock      (),
      .m_axi_awcache     (),
      .m_axi_awprot      (),
      .m_axi_awqos       (),
      .m_axi_awvalid     (controls[13]),
      .m_axi_awready     (1'b1),
      .m_axi_wdata       (),
      .m_axi_wstrb       (),
      .m_axi_wlast       (),
      .m_axi_wvalid      (controls[12]),
      .m_axi_wready      (1'b1),
      .m_axi_bid         ('0),
      .m_axi_bresp       ('0),
      .m_axi_bvalid      (1'b0),
      .m_axi_bready      (controls[11]),
      .m_axi_arid        (),
      .m_axi_araddr      (),
      .m_axi_arlen       (),
      .m_axi_arsize      (),
      .m_axi_arburst     (),
      .m_axi_arlock      (),
      .m_axi_arcache     (),
      .m_axi_arprot      (),
      .m_axi_arqos       (),
      .m_axi_arvalid     (controls[10]),
      .m_axi_arready     (1'b1),
      .m_axi_rid         ('0),
      .m_axi_rdata       ('0),
      .m_axi_rresp       ('0),
      .m_axi_rlast       (1'b0),
      .m_axi_rvalid      (1'b0),
      .m_axi_rready      (controls[9]),
      .ring_enable       (1'b0),
      .ring_base         ('0),
      .ring_size         ('0),
      .ring_tail         ('0),
      .ring_halted       (1'b0),
      .ring_head_clear   (1'b0),
      .ring_slot_free    (1'b1),
      .ring_submit_accept(1'b0),
      .ring_head         (),
      .ring_halt         (controls[8]),
      .ring_busy         (controls[7]),
      .ring_submit_valid (controls[6]),
      .ring_submit_image (),
      .job_start_valid   (1'b0),
      .job_start_ready   (1'b0),
      .job_desc          ('0),
      .job_slot          ('0),
      .job_placeholder   (1'b0),
      .job_start_withdraw(1'b0),
      .job_pending_valid ('0),
      .job_pending_id    ('0),
      .job_done_valid    (1'b0),
      .job_done_slot     ('0),
      .job_done_cut      (1'b0),
      .job_abort_valid   (1'b0),
      .job_abort_slot    ('0),
      .flush_busy        (controls[5]),
      .re_room           ('0),
      .channels_held     ('0),
      .ch_tvalid         (controls[4]),
      .ch_tready         (1'b1),
      .ch_tdata          (),
      .ch_tlast          (),
      .ch_tuser          (),
      .re_tvalid         (controls[3]),
      .re_tready         (1'b1),
      .re_tdata          (),
      .re_tlast          (),
      .re_tuser          (),
      .llr_tvalid        (1'b0),
      .llr_tready        (controls[2]),
      .llr_tdata         ('0),
      .llr_tlast         (1'b0),
      .llr_tuser         ('0),
      .status_valid      (1'b0),
      .status_slot       ('0),
      .status_code       ('0),
      .status_job_last   (1'b0),
      .status_kbest      (1'b0),
      .status_re_count   ('0),
      .status_pending    ('0),
      .retired_valid     (controls[1]),
      .retired_slot      (),
      .retired_code      (),
      .retired_job_last  (),
      .retired_kbest     (),
      .retired_re_count  (),
      .retired_pending   (),
      .fault_valid       (controls[0]),
      .fault_code        (),
      .fault_job_id      (),
      .fault_group_index ()
  );

  always #5 clk = ~clk;

  // Report every control output that is not 0 or 1, 3 ns after each falling edge.
  // Each bit is compared with 0 and 1, because Icarus gives $isunknown of a bit
  // picked by a computed index as 1.
  always @(negedge clk) begin
    #3;
    if (trace != 0) $fdisplay(trace, "%0t %b %b", $time, rst_n, controls);
    if (rst_n) begin
      cycle++;
      for (int index = 0; index < CONTROLS; index++) begin
        if (controls[CONTROLS-1-index] !== 1'b0 && controls[CONTROLS-1-index] !== 1'b1) begin
          $display("reset_x: %s is %b in cycle %0d after reset", names[index],
                   controls[CONTROLS-1-index], cycle);
          unknown++;
        end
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
