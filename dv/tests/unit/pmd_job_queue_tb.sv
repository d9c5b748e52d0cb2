// Job queue testbench top

module pmd_job_queue_tb
  import pmd_pkg::*;
#(
    parameter bit CPE = 1'b0,
    parameter bit DMA = 1'b1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [    APB_ADDR_W-1:0] paddr,
    input  logic [    APB_DATA_W-1:0] pwdata,
    input  logic [               3:0] pstrb,
    input  logic [               2:0] pprot,
    output logic [    APB_DATA_W-1:0] prdata,
    output logic                      pready,
    output logic                      pslverr,
    output logic                      irq,
    output logic                      start_valid,
    input  logic                      start_ready,
    output logic [ $bits(desc_t)-1:0] start_desc,
    output logic [        SLOT_W-1:0] start_slot,
    output logic                      start_placeholder,
    output logic [         SLOTS-1:0] pending_valid,
    output logic [SLOTS*JOB_ID_W-1:0] pending_id,
    input  logic                      done_valid,
    input  logic [        SLOT_W-1:0] done_slot,
    input  logic                      done_cut,
    input  logic [         SLOTS-1:0] slot_busy,
    input  logic                      last_offered,
    input  logic [        SLOT_W-1:0] last_offered_slot,
    output logic                      job_abort_valid,
    output logic [        SLOT_W-1:0] job_abort_slot,
    input  logic                      status_valid,
    input  logic [        SLOT_W-1:0] status_slot,
    input  logic [               3:0] status_code,
    input  logic                      status_job_last,
    input  logic                      status_kbest,
    input  logic [    RE_COUNT_W-1:0] status_re_count,
    input  logic [         SLOTS-1:0] status_pending,
    output logic                      fault_valid,
    output logic [               3:0] fault_code,
    output logic [      JOB_ID_W-1:0] fault_job_id,
    output logic                      completion_push
);

  // Hold the units in reset from time zero until the test has driven rst_n low for a
  // clock edge, because the checkers would otherwise judge the random state before it.
  logic powered = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) powered <= 1'b1;
  end

  assign unit_rst_n = rst_n && powered;

  localparam int unsigned NR = CPE ? NR_CPE : NR_HS;
  localparam int unsigned NT_MAX = CPE ? NT_MAX_CPE : NT_MAX_HS;

  logic kbest_clk_force;
  logic unused_outputs;

  pmd_ctrl_if u_ctrl (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  pmd_job_if u_job (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  pmd_abort_if u_abort (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  pmd_status_if u_status (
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
  pmd_fault_if u_fault[4] (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );

  // Ingest side of the job interface
  assign start_valid       = u_job.start_valid;
  assign u_job.start_ready = start_ready;
  assign start_desc        = u_job.desc;
  assign start_slot        = u_job.slot;
  assign start_placeholder = u_job.placeholder;
  assign pending_valid     = u_job.pending_valid;
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      pending_id[JOB_ID_W*slot+:JOB_ID_W] = u_job.pending_id[slot];
    end
  end
  assign u_job.done_valid          = done_valid;
  assign u_job.done_slot           = done_slot;
  assign u_job.done_cut            = done_cut;
  assign u_abort.slot_busy         = slot_busy;
  assign u_abort.last_offered      = last_offered;
  assign u_abort.last_offered_slot = last_offered_slot;
  assign job_abort_valid           = u_job.abort_valid;
  assign job_abort_slot            = u_job.abort_slot;

  // Group status from the packer
  assign u_status.valid            = status_valid;
  assign u_status.slot             = status_slot;
  assign u_status.code             = grp_code_e'(status_code);
  assign u_status.job_last         = status_job_last;
  assign u_status.kbest            = status_kbest;
  assign u_status.re_count         = status_re_count;
  assign u_status.pending          = status_pending;

  // Quiet units that are not part of this bench
  for (genvar source = 1; source < 4; source++) begin : g_quiet_fault
    assign u_fault[source].valid       = 1'b0;
    assign u_fault[source].code        = FAULT_NONE;
    assign u_fault[source].job_id      = '0;
    assign u_fault[source].group_index = '0;
  end
  assign u_tables.threshold_bank = 1'b0;
  assign u_tables.threshold_mod = MOD_QPSK;
  assign u_tables.threshold_bucket = '0;
  assign u_tables.label_bank = 1'b0;
  assign u_tables.label_mod = MOD_QPSK;
  assign u_ring.head = '0;
  assign u_ring.halt = 1'b0;
  assign u_ring.busy = 1'b0;
  assign u_ring.submit_valid = 1'b0;
  assign u_ring.submit_image = '0;
  assign unused_outputs = ^{kbest_clk_force, u_tables.threshold, u_tables.axis_label,
                            u_tables.bit_map, u_ring.enable, u_ring.base, u_ring.size,
                            u_ring.tail, u_ring.halted, u_ring.slot_free, u_ring.submit_accept,
                            u_ring.head_clear};

  // Observe the queue's own fault events
  assign fault_valid = u_fault[0].valid;
  assign fault_code = u_fault[0].code;
  assign fault_job_id = u_fault[0].job_id;
  assign completion_push = u_ctrl.completion_push;

  pmd_regs #(
      .NR    (NR),
      .NT_MAX(NT_MAX),
      .CPE   (CPE)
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

  pmd_job_queue #(
      .NR    (NR),
      .NT_MAX(NT_MAX),
      .CPE   (CPE),
      .DMA   (DMA)
  ) u_job_queue (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .ctrl     (u_ctrl.queue),
      .job      (u_job.queue),
      .abort_bus(u_abort.queue),
      .status   (u_status.sink),
      .fault    (u_fault[0].source)
  );

endmodule
