// Register file testbench top

module pmd_regs_tb
  import pmd_pkg::*;
#(
    parameter bit CPE = 1'b0,
    parameter bit DMA = 1'b1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    input  logic [           APB_ADDR_W-1:0] paddr,
    input  logic [           APB_DATA_W-1:0] pwdata,
    input  logic [                      3:0] pstrb,
    input  logic [                      2:0] pprot,
    output logic [           APB_DATA_W-1:0] prdata,
    output logic                             pready,
    output logic                             pslverr,
    output logic                             irq,
    output logic                             kbest_clk_force,
    output logic                             submit_valid,
    output logic [DESC_WORDS*APB_DATA_W-1:0] submit_image,
    input  logic                             submit_accept,
    output logic                             abort_valid,
    output logic [             JOB_ID_W-1:0] abort_id,
    input  logic                             abort_done,
    input  logic                             abort_found,
    output logic                             completion_pop,
    input  logic                             completion_push,
    input  logic [                     31:0] completion,
    input  logic [                 SLOT_W:0] completion_level,
    input  logic [                 SLOT_W:0] slots_used,
    input  logic                             ingest_busy,
    input  logic                             threshold_bank,
    input  logic [                      1:0] threshold_mod,
    input  logic [             BUCKET_W-1:0] threshold_bucket,
    output logic [             METRIC_W-1:0] threshold,
    input  logic                             label_bank,
    input  logic [                      1:0] label_mod,
    output logic [                     31:0] axis_label,
    output logic [                     23:0] bit_map,
    output logic                             ring_enable,
    output logic [           AXI_ADDR_W-1:0] ring_base,
    output logic [                      8:0] ring_size,
    output logic [                      8:0] ring_tail,
    output logic                             ring_halted,
    input  logic [                      8:0] ring_head,
    input  logic                             ring_halt,
    input  logic                             ring_busy,
    output logic                             ring_head_clear,
    output logic                             ring_slot_free,
    input  logic                             ring_submit_valid,
    input  logic [DESC_WORDS*APB_DATA_W-1:0] ring_submit_image,
    output logic                             ring_submit_accept,
    input  logic [                      3:0] fault_valid,
    input  logic [                  4*4-1:0] fault_code,
    input  logic [           4*JOB_ID_W-1:0] fault_job_id,
    input  logic [        4*GROUP_IDX_W-1:0] fault_group,
    input  logic                             status_valid,
    input  logic [               SLOT_W-1:0] status_slot,
    input  logic [                      3:0] status_code,
    input  logic                             status_job_last,
    input  logic                             status_kbest,
    input  logic [           RE_COUNT_W-1:0] status_re_count,
    input  logic [                SLOTS-1:0] status_pending
);

  // Hold the unit in reset from time zero until the test has driven rst_n low for a
  // clock edge, because the checkers would otherwise judge the random state before it.
  logic powered = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) powered <= 1'b1;
  end

  assign unit_rst_n = rst_n && powered;

  localparam int unsigned NR = CPE ? NR_CPE : NR_HS;
  localparam int unsigned NT_MAX = CPE ? NT_MAX_CPE : NT_MAX_HS;

  pmd_ctrl_if u_ctrl (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  pmd_table_if u_tables (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  pmd_ring_if u_ring (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  pmd_status_if u_status (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  pmd_fault_if u_fault[4] (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );

  // Queue side of the control interface
  always_comb begin
    for (int index = 0; index < DESC_WORDS; index++) begin
      submit_image[APB_DATA_W*index+:APB_DATA_W] = u_ctrl.submit_image[index];
    end
  end
  assign submit_valid              = u_ctrl.submit_valid;
  assign u_ctrl.submit_accept      = submit_accept;
  assign abort_valid               = u_ctrl.abort_valid;
  assign abort_id                  = u_ctrl.abort_id;
  assign u_ctrl.abort_done         = abort_done;
  assign u_ctrl.abort_found        = abort_found;
  assign completion_pop            = u_ctrl.completion_pop;
  assign u_ctrl.completion_push    = completion_push;
  assign u_ctrl.completion         = completion;
  assign u_ctrl.completion_level   = completion_level;
  assign u_ctrl.slots_used         = slots_used;
  assign u_ctrl.ingest_busy        = ingest_busy;

  // Table look-ups
  assign u_tables.threshold_bank   = threshold_bank;
  assign u_tables.threshold_mod    = mod_e'(threshold_mod);
  assign u_tables.threshold_bucket = threshold_bucket;
  assign threshold                 = u_tables.threshold;
  assign u_tables.label_bank       = label_bank;
  assign u_tables.label_mod        = mod_e'(label_mod);
  assign axis_label                = u_tables.axis_label;
  assign bit_map                   = u_tables.bit_map;

  // Ring
  assign ring_enable               = u_ring.enable;
  assign ring_base                 = u_ring.base;
  assign ring_size                 = u_ring.size;
  assign ring_tail                 = u_ring.tail;
  assign ring_halted               = u_ring.halted;
  assign u_ring.head               = ring_head;
  assign u_ring.halt               = ring_halt;
  assign u_ring.busy               = ring_busy;
  assign ring_head_clear           = u_ring.head_clear;
  assign ring_slot_free            = u_ring.slot_free;
  assign u_ring.submit_valid       = ring_submit_valid;
  assign ring_submit_accept        = u_ring.submit_accept;
  always_comb begin
    for (int index = 0; index < DESC_WORDS; index++) begin
      u_ring.submit_image[index] = ring_submit_image[APB_DATA_W*index+:APB_DATA_W];
    end
  end

  // Fault sources and group status
  for (genvar source = 0; source < 4; source++) begin : g_fault
    assign u_fault[source].valid       = fault_valid[source];
    assign u_fault[source].code        = fault_code_e'(fault_code[4*source+:4]);
    assign u_fault[source].job_id      = fault_job_id[JOB_ID_W*source+:JOB_ID_W];
    assign u_fault[source].group_index = fault_group[GROUP_IDX_W*source+:GROUP_IDX_W];
  end

  assign u_status.valid    = status_valid;
  assign u_status.slot     = status_slot;
  assign u_status.code     = grp_code_e'(status_code);
  assign u_status.job_last = status_job_last;
  assign u_status.kbest    = status_kbest;
  assign u_status.re_count = status_re_count;
  assign u_status.pending  = status_pending;

  pmd_regs #(
      .NR    (NR),
      .NT_MAX(NT_MAX),
      .CPE   (CPE),
      .DMA   (DMA)
  ) u_regs (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .kbest_clk_force(kbest_clk_force),
      .ctrl           (u_ctrl.regs),
      .tables         (u_tables.regs),
      .ring           (u_ring.regs),
      .fault_queue    (u_fault[0].sink),
      .fault_ingest   (u_fault[1].sink),
      .fault_qrd      (u_fault[2].sink),
      .fault_dma      (u_fault[3].sink),
      .status         (u_status.sink)
  );

endmodule
