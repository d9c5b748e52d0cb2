// DMA read side testbench top

module pmd_dma_read_tb
  import pmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4 read channels
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // Ring registers and descriptor submit
    input  logic                             ring_enable,
    input  logic [           AXI_ADDR_W-1:0] ring_base,
    input  logic [         RING_INDEX_W-1:0] ring_size,
    input  logic [         RING_INDEX_W-1:0] ring_tail,
    input  logic                             ring_halted,
    input  logic                             ring_slot_free,
    input  logic                             ring_submit_accept,
    input  logic                             ring_head_clear,
    output logic [         RING_INDEX_W-1:0] ring_head,
    output logic                             ring_halt,
    output logic                             ring_busy,
    output logic                             ring_submit_valid,
    output logic [DESC_WORDS*APB_DATA_W-1:0] ring_submit_image,

    // Job starts and aborts
    input  logic                       job_start_valid,
    input  logic                       job_start_ready,
    input  logic [       JOB_ID_W-1:0] job_id,
    input  logic [                3:0] job_layers,
    input  logic [                2:0] job_group_rbs,
    input  logic [  GROUP_COUNT_W-1:0] job_group_count,
    input  logic [     AXI_ADDR_W-1:0] job_channel_addr,
    input  logic [     AXI_ADDR_W-1:0] job_re_addr,
    input  logic [         SLOT_W-1:0] job_slot,
    input  logic                       job_placeholder,
    input  logic                       job_abort_valid,
    input  logic [         SLOT_W-1:0] job_abort_slot,
    output logic                       flush_busy,
    input  logic [         RE_BUF_W:0] re_room,
    input  logic [CHANNELS_HELD_W-1:0] channels_held,

    // Packet streams
    output logic              ch_tvalid,
    input  logic              ch_tready,
    output logic [AXIS_W-1:0] ch_tdata,
    output logic              ch_tlast,
    output logic              ch_tuser,
    output logic              re_tvalid,
    input  logic              re_tready,
    output logic [AXIS_W-1:0] re_tdata,
    output logic              re_tlast,
    output logic              re_tuser,

    // Write-side fault into the merge, and the merged fault
    input  logic                   write_fault_valid,
    input  logic [            3:0] write_fault_code,
    input  logic [   JOB_ID_W-1:0] write_fault_job_id,
    input  logic [GROUP_IDX_W-1:0] write_fault_group_index,
    output logic                   fault_valid,
    output logic [            3:0] fault_code,
    output logic [   JOB_ID_W-1:0] fault_job_id,
    output logic [GROUP_IDX_W-1:0] fault_group_index
);

  // Hold the unit in reset from time zero until the test has driven rst_n low for a
  // clock edge, because the checkers would otherwise judge the random state before it.
  logic powered = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) powered <= 1'b1;
  end

  assign unit_rst_n = rst_n && powered;

  pmd_axi_if axi (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  pmd_ring_if ring (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  pmd_job_if job (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  pmd_flush_if flush (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  pmd_axis_if #(
      .DATA_W(AXIS_W),
      .USER_W(1)
  ) ch (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  pmd_axis_if #(
      .DATA_W(AXIS_W),
      .USER_W(1)
  ) re (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  pmd_fault_if write_fault (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  pmd_fault_if fault (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );

  // Read side under test
  pmd_dma_read_side u_read_side (
      .clk        (clk),
      .rst_n      (unit_rst_n),
      .axi        (axi),
      .ring       (ring),
      .job        (job),
      .flush      (flush),
      .ch         (ch),
      .re         (re),
      .write_fault(write_fault),
      .fault      (fault)
  );

  // AXI read channels
  pmd_axi_read_port u_axi_read_port (
      .axi(axi),
      .*
  );

  // Ring
  assign ring.enable = ring_enable;
  assign ring.base = ring_base;
  assign ring.size = ring_size;
  assign ring.tail = ring_tail;
  assign ring.halted = ring_halted;
  assign ring.slot_free = ring_slot_free;
  assign ring.submit_accept = ring_submit_accept;
  assign ring.head_clear = ring_head_clear;
  assign ring_head = ring.head;
  assign ring_halt = ring.halt;
  assign ring_busy = ring.busy;
  assign ring_submit_valid = ring.submit_valid;
  assign ring_submit_image = ring.submit_image;

  // Job monitor
  always_comb begin
    job.desc              = '0;
    job.desc.job_id       = job_id;
    job.desc.layers       = job_layers;
    job.desc.group_rbs    = job_group_rbs;
    job.desc.group_count  = job_group_count;
    job.desc.channel_addr = job_channel_addr;
    job.desc.re_addr      = job_re_addr;
  end

  assign job.start_valid = job_start_valid;
  assign job.start_ready = job_start_ready;
  assign job.slot = job_slot;
  assign job.placeholder = job_placeholder;
  assign job.start_withdraw = 1'b0;
  assign job.pending_valid = '0;
  assign job.pending_id = '{default: '0};
  assign job.abort_valid = job_abort_valid;
  assign job.abort_slot = job_abort_slot;
  assign job.done_valid = 1'b0;
  assign job.done_slot = '0;
  assign job.done_cut = 1'b0;
  assign flush_busy = flush.busy;
  assign flush.re_room = re_room;
  assign flush.channels_held = channels_held;

  // Streams
  assign ch_tvalid = ch.tvalid;
  assign ch_tdata = ch.tdata;
  assign ch_tlast = ch.tlast;
  assign ch_tuser = ch.tuser;
  assign ch.tready = ch_tready;
  assign re_tvalid = re.tvalid;
  assign re_tdata = re.tdata;
  assign re_tlast = re.tlast;
  assign re_tuser = re.tuser;
  assign re.tready = re_tready;

  // Faults
  assign write_fault.valid = write_fault_valid;
  assign write_fault.code = fault_code_e'(write_fault_code);
  assign write_fault.job_id = write_fault_job_id;
  assign write_fault.group_index = write_fault_group_index;
  assign fault_valid = fault.valid;
  assign fault_code = fault.code;
  assign fault_job_id = fault.job_id;
  assign fault_group_index = fault.group_index;

endmodule
