// Packet reader and RE buffer layout wrapper

// Lays out ingest without its normalizer, with the RE buffer banks that it writes. Synthesize
// it with syn/pmd_normalize_shell_syn.sv in place of the normalizer, which is laid out on its
// own through syn/pmd_normalize_syn.sv. The banks are those of the RE issue, written as the
// RE issue writes them and read from flops. The stream payloads and the job queue's side are
// shifted in from a narrow chain, and the outputs are folded onto a few pins. The chain and
// the fold are not part of the design.

module pmd_ingest_reader_syn
  import pmd_pkg::*;
#(
    parameter int unsigned NR = NR_CPE,
    parameter int unsigned NT_MAX = NT_MAX_CPE,
    parameter int unsigned Y_W = Y_W_CPE,
    parameter bit DMA = 1'b1,
    parameter int unsigned MIN_RBS = MIN_RBS_CPE,
    parameter int unsigned LOAD_W = 8,
    parameter int unsigned OBSERVE_W = 8,
    localparam int unsigned LANES = NR / 2,
    localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Load chain
    input logic [LOAD_W-1:0] load_data,

    // Stream handshakes from the DMA
    input  logic ch_tvalid,
    output logic ch_tready,
    input  logic re_tvalid,
    output logic re_tready,

    // Folded outputs
    output logic [OBSERVE_W-1:0] observe
);

  // Stream payloads, job queue, packer, abort flush and RE issue, as they drive ingest
  typedef struct packed {
    logic [AXIS_W-1:0]              ch_tdata;
    logic                           ch_tlast;
    logic                           ch_tuser;
    logic [AXIS_W-1:0]              re_tdata;
    logic                           re_tlast;
    logic                           re_tuser;
    logic                           job_start_valid;
    desc_t                          job_desc;
    logic [SLOT_W-1:0]              job_slot;
    logic                           job_placeholder;
    logic                           job_start_withdraw;
    logic [SLOTS-1:0]               job_pending_valid;
    logic [SLOTS-1:0][JOB_ID_W-1:0] job_pending_id;
    logic                           job_abort_valid;
    logic [SLOT_W-1:0]              job_abort_slot;
    logic                           ctx_free;
    logic                           rob_free;
    logic                           flush_busy;
    logic                           rebuf_read_enable;
    logic [RE_BUF_W:0]              rebuf_read_pointer;
  } loaded_t;

  // Outputs of ingest's own logic and the words read from the RE buffer
  typedef struct packed {
    logic                         job_start_ready;
    logic                         job_done_valid;
    logic [SLOT_W-1:0]            job_done_slot;
    logic                         job_done_cut;
    logic [RE_BUF_W:0]            flush_re_room;
    logic [CHANNELS_HELD_W-1:0]   flush_channels_held;
    logic [RE_BUF_W:0]            rebuf_commit_pointer;
    logic                         fault_valid;
    fault_code_e                  fault_code;
    logic [JOB_ID_W-1:0]          fault_job_id;
    logic [GROUP_IDX_W-1:0]       fault_group_index;
    logic [LANES-1:0][AXIS_W-1:0] read_data;
  } observed_t;

  logic      [$bits(loaded_t)-1:0] chain;
  loaded_t                         loaded;
  logic                            held_ch_tvalid;
  logic                            held_re_tvalid;
  logic      [         AXIS_W-1:0] read_data      [LANES];
  observed_t                       observed;

  pmd_axis_if #(
      .DATA_W(AXIS_W),
      .USER_W(1)
  ) ch (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_axis_if #(
      .DATA_W(AXIS_W),
      .USER_W(1)
  ) re (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_job_if job (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_flush_if flush (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_qrd_in_if #(
      .NR    (NR),
      .NT_MAX(NT_MAX)
  ) qrd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_grp_info_if #(
      .NT_MAX(NT_MAX)
  ) info (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_release_if release_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_fault_if fault (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pmd_rebuf_if #(
      .NR(NR)
  ) rebuf (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Shift the payloads and the neighbours' registers in
  pmd_load_chain_syn #(
      .WIDTH ($bits(loaded_t)),
      .LOAD_W(LOAD_W)
  ) u_load (
      .clk      (clk),
      .load_data(load_data),
      .chain    (chain)
  );

  assign loaded = loaded_t'(chain);

  // Register the stream handshakes, as the DMA drives and takes them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_ch_tvalid <= 1'b0;
      held_re_tvalid <= 1'b0;
    end else begin
      held_ch_tvalid <= ch_tvalid;
      held_re_tvalid <= re_tvalid;
    end
    ch_tready <= ch.tready;
    re_tready <= re.tready;
  end

  // Drive the streams
  assign ch.tvalid = held_ch_tvalid;
  assign ch.tdata = loaded.ch_tdata;
  assign ch.tlast = loaded.ch_tlast;
  assign ch.tuser = loaded.ch_tuser;
  assign re.tvalid = held_re_tvalid;
  assign re.tdata = loaded.re_tdata;
  assign re.tlast = loaded.re_tlast;
  assign re.tuser = loaded.re_tuser;

  // Drive the job queue's side
  assign job.start_valid = loaded.job_start_valid;
  assign job.desc = loaded.job_desc;
  assign job.slot = loaded.job_slot;
  assign job.placeholder = loaded.job_placeholder;
  assign job.start_withdraw = loaded.job_start_withdraw;
  assign job.pending_valid = loaded.job_pending_valid;
  assign job.abort_valid = loaded.job_abort_valid;
  assign job.abort_slot = loaded.job_abort_slot;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      job.pending_id[slot] = loaded.job_pending_id[slot];
    end
  end

  // Drive the packer's releases and the DMA's abort flush
  assign release_bus.ctx_free = loaded.ctx_free;
  assign release_bus.rob_free = loaded.rob_free;
  assign flush.busy = loaded.flush_busy;

  // Leave the QRD's ready low. It reaches only the normalizer shell.
  assign qrd.ready = 1'b0;

  pmd_ingest #(
      .NR     (NR),
      .NT_MAX (NT_MAX),
      .Y_W    (Y_W),
      .DMA    (DMA),
      .MIN_RBS(MIN_RBS)
  ) u_ingest (
      .clk        (clk),
      .rst_n      (rst_n),
      .ch         (ch.sink),
      .re         (re.sink),
      .job        (job.ingest),
      .flush      (flush.ingest),
      .qrd        (qrd.source),
      .info       (info.source),
      .release_bus(release_bus.sink),
      .fault      (fault.source),
      .rebuf      (rebuf.ingest)
  );

  // RE buffer, one bank per beat of an RE, as in the RE issue
  assign rebuf.read_pointer = loaded.rebuf_read_pointer;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_bank
    pmd_ram_1r1w #(
        .DEPTH(RE_BUF_DEPTH),
        .WIDTH(AXIS_W)
    ) u_bank (
        .clk          (clk),
        .write_enable (rebuf.write_enable && (32'(rebuf.write_lane) == lane)),
        .write_address(rebuf.write_address),
        .write_data   (rebuf.write_data),
        .read_enable  (loaded.rebuf_read_enable),
        .read_address (loaded.rebuf_read_pointer[RE_BUF_W-1:0]),
        .read_data    (read_data[lane])
    );
  end

  // Take the outputs and the read words into flops and fold them onto the pins
  always_comb begin
    observed.job_start_ready      = job.start_ready;
    observed.job_done_valid       = job.done_valid;
    observed.job_done_slot        = job.done_slot;
    observed.job_done_cut         = job.done_cut;
    observed.flush_re_room        = flush.re_room;
    observed.flush_channels_held  = flush.channels_held;
    observed.rebuf_commit_pointer = rebuf.commit_pointer;
    observed.fault_valid          = fault.valid;
    observed.fault_code           = fault.code;
    observed.fault_job_id         = fault.job_id;
    observed.fault_group_index    = fault.group_index;
    for (int lane = 0; lane < LANES; lane++) begin
      observed.read_data[lane] = read_data[lane];
    end
  end

  pmd_observe_syn #(
      .WIDTH    ($bits(observed_t)),
      .OBSERVE_W(OBSERVE_W)
  ) u_observe (
      .clk    (clk),
      .bits   (observed),
      .observe(observe)
  );

endmodule
