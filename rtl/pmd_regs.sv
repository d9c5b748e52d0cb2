// APB register file

module pmd_regs
  import pmd_pkg::*;
#(
    parameter int unsigned NR     = NR_HS,
    parameter int unsigned NT_MAX = NT_MAX_HS,
    parameter bit          CPE    = 1'b0,
    parameter bit          DMA    = 1'b0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 psel,
    input  logic                                 penable,
    input  logic                                 pwrite,
    input  logic              [  APB_ADDR_W-1:0] paddr,
    input  logic              [  APB_DATA_W-1:0] pwdata,
    input  logic              [APB_DATA_W/8-1:0] pstrb,
    input  logic              [             2:0] pprot,
    output logic              [  APB_DATA_W-1:0] prdata,
    output logic                                 pready,
    output logic                                 pslverr,
    output logic                                 irq,
    output logic                                 kbest_clk_force,
           pmd_ctrl_if.regs                      ctrl,
           pmd_table_if.regs                     tables,
           pmd_ring_if.regs                      ring,
           pmd_fault_if.sink                     fault_queue,
           pmd_fault_if.sink                     fault_ingest,
           pmd_fault_if.sink                     fault_qrd,
           pmd_fault_if.sink                     fault_dma,
           pmd_status_if.sink                    status
);

  typedef logic [APB_DATA_W-1:0] word_t;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_CLEAR = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_JOB_WORD = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_JOB_SUBMIT = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_ABORT = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_ABORT_STATUS = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMPLETION = 12'h070;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMPLETION_LEVEL = 12'h074;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_CAPTURE = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_COUNT = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAT_GROUPS_LMMSE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAT_GROUPS_KBEST = 12'h104;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAT_RES = 12'h108;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAT_JOBS = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAT_CLEAR = 12'h110;
  localparam logic [APB_ADDR_W-1:0] ADDR_THRESHOLD = 12'h200;
  localparam logic [APB_ADDR_W-1:0] ADDR_LABEL = 12'h300;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_BASE_LO = 12'h400;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_BASE_HI = 12'h404;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_SIZE = 12'h408;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_HEAD = 12'h40C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_TAIL = 12'h410;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_CTRL = 12'h414;

  localparam word_t ID_VALUE = 32'h504D_4401;
  localparam word_t BUILD_VALUE = {
    15'd0, CPE, 4'($clog2(CTX)), 1'b0, 3'(SLOTS), 4'(NT_MAX), 4'(NR)
  };
  localparam word_t VERSION_VALUE = word_t'({RELEASE_MAJOR, RELEASE_MINOR});

  // Interrupt causes
  localparam int unsigned IRQ_COMPLETION = 0;
  localparam int unsigned IRQ_FAULT = 1;
  localparam int unsigned IRQ_RING_HALT = 2;
  localparam int unsigned IRQ_SUBMIT_OVERFLOW = 3;
  localparam int unsigned IRQ_CAUSES = 4;

  localparam int unsigned FAULT_SOURCES = 4;
  localparam int unsigned FAULT_COUNT_W = 16;
  localparam int unsigned STAT_W = 32;

  localparam word_t RING_BASE_LOW_MASK = 32'hFFFF_FFC0;
  localparam int unsigned LABEL_MAP_W = Q_MAX * 4;

  // Address decode
  logic        [   APB_ADDR_W-1:0] address;
  logic                            access;
  logic                            write_access;
  logic                            read_access;
  logic                            mapped;
  word_t                           read_data;
  logic                            job_word_hit;
  logic        [              3:0] job_word_index;
  logic                            fault_count_hit;
  logic        [              3:0] fault_count_index;
  logic                            threshold_hit;
  logic                            label_hit;
  logic                            table_bank;
  logic        [              1:0] table_mod;
  logic                            table_upper;
  logic                            ring_hit;

  // Register state
  logic                            ring_enable;
  logic                            submit_overflow;
  logic        [   IRQ_CAUSES-1:0] irq_enable;
  logic        [   IRQ_CAUSES-1:0] irq_status;
  logic                            irq_fault;
  logic                            irq_ring_halt;
  logic                            irq_overflow;
  logic                            irq_pending;
  word_t                           staging           [   DESC_WORDS];
  logic                            abort_done;
  logic                            abort_found;
  logic        [     JOB_ID_W-1:0] abort_id;
  logic                            capture_valid;
  fault_code_e                     capture_code;
  logic        [     JOB_ID_W-1:0] capture_job_id;
  logic        [  GROUP_IDX_W-1:0] capture_group;
  logic        [FAULT_COUNT_W-1:0] fault_count       [  FAULT_CODES];
  logic        [       STAT_W-1:0] stat_groups_lmmse;
  logic        [       STAT_W-1:0] stat_groups_kbest;
  logic        [       STAT_W-1:0] stat_res;
  logic        [       STAT_W-1:0] stat_jobs;
  logic        [     METRIC_W-1:0] threshold_table   [        BANKS] [MODS] [BUCKETS];
  logic        [    PAM_MAX*4-1:0] axis_label_table  [        BANKS] [MODS];
  logic        [  LABEL_MAP_W-1:0] bit_map_table     [        BANKS] [MODS];
  logic        [   AXI_ADDR_W-1:0] ring_base;
  logic        [ RING_INDEX_W-1:0] ring_size;
  logic        [ RING_INDEX_W-1:0] ring_tail;
  logic                            ring_halted;

  // Fault events of every source
  logic        [FAULT_SOURCES-1:0] event_valid;
  fault_code_e                     event_code        [FAULT_SOURCES];
  logic        [     JOB_ID_W-1:0] event_job_id      [FAULT_SOURCES];
  logic        [  GROUP_IDX_W-1:0] event_group       [FAULT_SOURCES];
  logic                            first_valid;
  fault_code_e                     first_code;
  logic        [     JOB_ID_W-1:0] first_job_id;
  logic        [  GROUP_IDX_W-1:0] first_group;

  // Write strobes of single-bit commands
  logic                            submit_write;
  logic                            abort_write;
  logic                            overflow_clear;
  logic                            irq_clear_write;
  logic                            capture_clear;
  logic                            stat_clear;
  logic                            submit_refused;
  logic                            ring_submit;
  logic                            unused_inputs;

  assign unused_inputs = ^{paddr[1:0], pprot, status.slot, status.job_last, status.pending};

  // Zero-wait slave, held off only in reset
  assign pready = rst_n;
  assign access = psel && penable && pready;
  assign write_access = access && pwrite;
  assign read_access = access && !pwrite;
  assign address = {paddr[APB_ADDR_W-1:2], 2'b00};

  // Decode the register arrays
  assign job_word_hit = address >= ADDR_JOB_WORD && address < ADDR_JOB_SUBMIT;
  assign job_word_index = 4'((address - ADDR_JOB_WORD) >> 2);
  assign fault_count_hit = address[APB_ADDR_W-1:6] == ADDR_FAULT_COUNT[APB_ADDR_W-1:6];
  assign fault_count_index = address[5:2];
  assign table_bank = address[5];
  assign table_mod = address[4:3];
  assign table_upper = address[2];
  assign threshold_hit = address[APB_ADDR_W-1:6] == ADDR_THRESHOLD[APB_ADDR_W-1:6] &&
      table_mod != 2'd3;
  assign label_hit = address[APB_ADDR_W-1:6] == ADDR_LABEL[APB_ADDR_W-1:6] && table_mod != 2'd3;
  assign ring_hit = CPE && address >= ADDR_RING_BASE_LO && address <= ADDR_RING_CTRL;

  // Merge strobed bytes into a word
  function automatic word_t merge(word_t old, word_t data, logic [APB_DATA_W/8-1:0] strobe);
    word_t merged;
    merged = old;
    for (int lane = 0; lane < APB_DATA_W / 8; lane++) begin
      if (strobe[lane]) merged[8*lane+:8] = data[8*lane+:8];
    end
    return merged;
  endfunction

  // Command bits sit in byte 0
  assign submit_write = write_access && address == ADDR_JOB_SUBMIT && pstrb[0] && pwdata[0];
  assign abort_write = write_access && address == ADDR_ABORT && pstrb[0];
  assign overflow_clear = write_access && address == ADDR_STATUS && pstrb[0] && pwdata[0];
  assign irq_clear_write = write_access && address == ADDR_IRQ_CLEAR && pstrb[0];
  assign capture_clear = write_access && address == ADDR_FAULT_CAPTURE && pstrb[0] && pwdata[0];
  assign stat_clear = write_access && address == ADDR_STAT_CLEAR && pstrb[0] && pwdata[0];

  // Hand commands to the job queue
  // A ring descriptor waits while an APB submit or abort is written or an abort
  // is being judged, because the queue takes one command of each kind at a
  // time and would otherwise drop the abort fault behind a rejected descriptor.
  assign ring_submit = CPE && ring.submit_valid && ctrl.submit_accept && !submit_write &&
      !abort_write && !ctrl.abort_done;
  assign ctrl.submit_valid = submit_write || ring_submit;
  assign ctrl.abort_valid = abort_write;
  assign ctrl.abort_id = pwdata[JOB_ID_W-1:0];
  assign ctrl.completion_pop = read_access && address == ADDR_COMPLETION && ctrl.completion.valid;
  always_comb begin
    for (int index = 0; index < DESC_WORDS; index++) begin
      ctrl.submit_image[index] = ring_submit ? ring.submit_image[index] : staging[index];
    end
  end

  assign submit_refused     = submit_write && !ctrl.submit_accept;
  assign ring.submit_accept = ring_submit;
  assign ring.slot_free     = CPE && ctrl.submit_accept;
  assign pslverr            = access && (!mapped || submit_refused);

  // Read mux
  always_comb begin
    read_data = '0;
    mapped    = 1'b1;
    if (job_word_hit) begin
      read_data = staging[job_word_index];
    end else if (fault_count_hit) begin
      read_data = word_t'(fault_count[fault_count_index]);
    end else if (threshold_hit) begin
      for (int lane = 0; lane < 4; lane++) begin
        read_data[8*lane+:8] = threshold_table[table_bank][table_mod][{table_upper, 2'(lane)}];
      end
    end else if (label_hit) begin
      read_data = table_upper ? word_t'(bit_map_table[table_bank][table_mod])
                              : axis_label_table[table_bank][table_mod];
    end else if (ring_hit) begin
      case (address)
        ADDR_RING_BASE_LO: read_data = ring_base[31:0];
        ADDR_RING_BASE_HI: read_data = ring_base[63:32];
        ADDR_RING_SIZE:    read_data = word_t'(ring_size);
        ADDR_RING_HEAD:    read_data = word_t'(ring.head);
        ADDR_RING_TAIL:    read_data = word_t'(ring_tail);
        default:           read_data = word_t'({ring.busy, ring_halted});
      endcase
    end else begin
      case (address)
        ADDR_ID: read_data = ID_VALUE;
        ADDR_BUILD: read_data = BUILD_VALUE;
        ADDR_VERSION: read_data = VERSION_VALUE;
        ADDR_CTRL: read_data = word_t'({ring_enable, kbest_clk_force});
        ADDR_IRQ_ENABLE: read_data = word_t'(irq_enable);
        ADDR_IRQ_STATUS: read_data = word_t'(irq_status);
        ADDR_ABORT_STATUS: read_data = word_t'({abort_id, 6'd0, abort_found, abort_done});
        ADDR_COMPLETION: read_data = ctrl.completion;
        ADDR_COMPLETION_LEVEL: read_data = word_t'(ctrl.completion_level);
        ADDR_STAT_GROUPS_LMMSE: read_data = stat_groups_lmmse;
        ADDR_STAT_GROUPS_KBEST: read_data = stat_groups_kbest;
        ADDR_STAT_RES: read_data = stat_res;
        ADDR_STAT_JOBS: read_data = stat_jobs;
        ADDR_IRQ_CLEAR, ADDR_JOB_SUBMIT, ADDR_ABORT, ADDR_STAT_CLEAR: read_data = '0;
        ADDR_STATUS: begin
          read_data[0]   = submit_overflow;
          read_data[6:4] = ctrl.slots_used;
          read_data[12]  = ctrl.ingest_busy;
        end
        ADDR_FAULT_CAPTURE: begin
          read_data = {capture_group, capture_job_id, capture_code, 3'd0, capture_valid};
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  assign prdata = read_access ? read_data : '0;

  // Control, status and interrupt enables
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kbest_clk_force <= 1'b0;
      submit_overflow <= 1'b0;
      irq_enable      <= '0;
    end else begin
      if (write_access && address == ADDR_CTRL && pstrb[0]) begin
        kbest_clk_force <= pwdata[0];
      end
      if (submit_refused) begin
        submit_overflow <= 1'b1;
      end else if (overflow_clear) begin
        submit_overflow <= 1'b0;
      end
      if (write_access && address == ADDR_IRQ_ENABLE && pstrb[0]) begin
        irq_enable <= pwdata[IRQ_CAUSES-1:0];
      end
    end
  end

  // Staging image
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < DESC_WORDS; index++) begin
        staging[index] <= '0;
      end
    end else if (write_access && job_word_hit) begin
      staging[job_word_index] <= merge(staging[job_word_index], pwdata, pstrb);
    end
  end

  // Latch the abort result a cycle after the write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_done  <= 1'b0;
      abort_found <= 1'b0;
      abort_id    <= '0;
    end else if (abort_write) begin
      abort_done  <= 1'b0;
      abort_found <= 1'b0;
      abort_id    <= pwdata[JOB_ID_W-1:0];
    end else if (ctrl.abort_done) begin
      abort_done  <= 1'b1;
      abort_found <= ctrl.abort_found;
    end
  end

  // Gather fault events
  always_comb begin
    event_valid[0]  = fault_queue.valid;
    event_code[0]   = fault_queue.code;
    event_job_id[0] = fault_queue.job_id;
    event_group[0]  = fault_queue.group_index;
    event_valid[1]  = fault_ingest.valid;
    event_code[1]   = fault_ingest.code;
    event_job_id[1] = fault_ingest.job_id;
    event_group[1]  = fault_ingest.group_index;
    event_valid[2]  = fault_qrd.valid;
    event_code[2]   = fault_qrd.code;
    event_job_id[2] = fault_qrd.job_id;
    event_group[2]  = fault_qrd.group_index;
    event_valid[3]  = DMA && fault_dma.valid;
    event_code[3]   = DMA ? fault_dma.code : FAULT_NONE;
    event_job_id[3] = DMA ? fault_dma.job_id : '0;
    event_group[3]  = DMA ? fault_dma.group_index : '0;
  end

  // Pick the lowest code of the cycle
  always_comb begin
    first_valid  = 1'b0;
    first_code   = FAULT_NONE;
    first_job_id = '0;
    first_group  = '0;
    for (int source = 0; source < FAULT_SOURCES; source++) begin
      if (event_valid[source] && (!first_valid || event_code[source] < first_code)) begin
        first_valid  = 1'b1;
        first_code   = event_code[source];
        first_job_id = event_job_id[source];
        first_group  = event_group[source];
      end
    end
  end

  // Capture the first fault
  // A fault in the cycle of a clear is captured, as for an interrupt cause.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_valid  <= 1'b0;
      capture_code   <= FAULT_NONE;
      capture_job_id <= '0;
      capture_group  <= '0;
    end else if (first_valid && (!capture_valid || capture_clear)) begin
      capture_valid  <= 1'b1;
      capture_code   <= first_code;
      capture_job_id <= first_job_id;
      capture_group  <= first_group;
    end else if (capture_clear) begin
      capture_valid  <= 1'b0;
      capture_code   <= FAULT_NONE;
      capture_job_id <= '0;
      capture_group  <= '0;
    end
  end

  // Count faults per code
  for (genvar code = 0; code < FAULT_CODES; code++) begin : g_fault_count
    logic [            2:0] hits;
    logic [FAULT_COUNT_W:0] sum;
    logic                   clear;

    always_comb begin
      hits = '0;
      for (int source = 0; source < FAULT_SOURCES; source++) begin
        hits = hits + 3'(event_valid[source] && event_code[source] == fault_code_e'(code));
      end
    end

    assign sum = {1'b0, fault_count[code]} + (FAULT_COUNT_W + 1)'(hits);
    assign clear = write_access && fault_count_hit && fault_count_index == 4'(code) &&
        pstrb[1:0] != '0;

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        fault_count[code] <= '0;
      end else if (sum[FAULT_COUNT_W]) begin
        fault_count[code] <= '1;
      end else begin
        fault_count[code] <= sum[FAULT_COUNT_W-1:0];
      end
    end
  end

  // Interrupt causes, a set beats a clear of the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_fault    <= 1'b0;
      irq_overflow <= 1'b0;
    end else begin
      if (event_valid != '0) begin
        irq_fault <= 1'b1;
      end else if (irq_clear_write && pwdata[IRQ_FAULT]) begin
        irq_fault <= 1'b0;
      end
      if (submit_refused) begin
        irq_overflow <= 1'b1;
      end else if (irq_clear_write && pwdata[IRQ_SUBMIT_OVERFLOW]) begin
        irq_overflow <= 1'b0;
      end
    end
  end

  // Ring halt cause
  if (CPE) begin : g_ring_halt
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        irq_ring_halt <= 1'b0;
      end else if (ring.halt) begin
        irq_ring_halt <= 1'b1;
      end else if (irq_clear_write && pwdata[IRQ_RING_HALT]) begin
        irq_ring_halt <= 1'b0;
      end
    end
  end else begin : g_no_ring_halt
    assign irq_ring_halt = 1'b0;
  end

  always_comb begin
    irq_status                      = '0;
    irq_status[IRQ_COMPLETION]      = ctrl.completion_level != '0;
    irq_status[IRQ_FAULT]           = irq_fault;
    irq_status[IRQ_RING_HALT]       = irq_ring_halt;
    irq_status[IRQ_SUBMIT_OVERFLOW] = irq_overflow;
  end

  // Register the interrupt line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_pending <= 1'b0;
    end else begin
      irq_pending <= (irq_status & irq_enable) != '0;
    end
  end

  // Gate with rst_n so that irq drops in the first cycle of a reset
  assign irq = irq_pending && rst_n;

  // Statistics counters wrap, and a clear beats an increment
  always_ff @(posedge clk) begin
    if (!rst_n || stat_clear) begin
      stat_groups_lmmse <= '0;
      stat_groups_kbest <= '0;
      stat_res          <= '0;
      stat_jobs         <= '0;
    end else begin
      if (status.valid && status.code == GRP_OK && !status.kbest) begin
        stat_groups_lmmse <= stat_groups_lmmse + 1'b1;
      end
      if (status.valid && status.code == GRP_OK && status.kbest) begin
        stat_groups_kbest <= stat_groups_kbest + 1'b1;
      end
      if (status.valid) begin
        stat_res <= stat_res + STAT_W'(status.re_count);
      end
      if (ctrl.completion_push) begin
        stat_jobs <= stat_jobs + 1'b1;
      end
    end
  end

  // Tables hold data only, so they have no reset
  always_ff @(posedge clk) begin
    if (write_access && threshold_hit) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (pstrb[lane]) begin
          threshold_table[table_bank][table_mod][{table_upper, 2'(lane)}] <= pwdata[8*lane+:8];
        end
      end
    end
    if (write_access && label_hit && !table_upper) begin
      axis_label_table[table_bank][table_mod] <=
          merge(axis_label_table[table_bank][table_mod], pwdata, pstrb);
    end
    if (write_access && label_hit && table_upper) begin
      bit_map_table[table_bank][table_mod] <=
          LABEL_MAP_W'(merge(word_t'(bit_map_table[table_bank][table_mod]), pwdata, pstrb));
    end
  end

  // Table read ports
  always_comb begin
    tables.threshold  = '0;
    tables.axis_label = '0;
    tables.bit_map    = '0;
    if (32'(tables.threshold_mod) < MODS) begin
      tables.threshold =
          threshold_table[tables.threshold_bank][tables.threshold_mod][tables.threshold_bucket];
    end
    if (32'(tables.label_mod) < MODS) begin
      tables.axis_label = axis_label_table[tables.label_bank][tables.label_mod];
      tables.bit_map    = bit_map_table[tables.label_bank][tables.label_mod];
    end
  end

  // Descriptor ring registers
  if (CPE) begin : g_ring
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ring_enable <= 1'b0;
        ring_base   <= '0;
        ring_size   <= '0;
        ring_tail   <= '0;
        ring_halted <= 1'b0;
      end else begin
        if (write_access && address == ADDR_CTRL && pstrb[0]) begin
          ring_enable <= pwdata[1];
        end
        if (write_access && address == ADDR_RING_BASE_LO) begin
          ring_base[31:0] <= merge(ring_base[31:0], pwdata, pstrb) & RING_BASE_LOW_MASK;
        end
        if (write_access && address == ADDR_RING_BASE_HI) begin
          ring_base[63:32] <= merge(ring_base[63:32], pwdata, pstrb);
        end
        if (write_access && address == ADDR_RING_SIZE) begin
          ring_size <= RING_INDEX_W'(merge(word_t'(ring_size), pwdata, pstrb));
        end
        if (write_access && address == ADDR_RING_TAIL) begin
          ring_tail <= RING_INDEX_W'(merge(word_t'(ring_tail), pwdata, pstrb));
        end
        if (ring.halt) begin
          ring_halted <= 1'b1;
        end else if (write_access && address == ADDR_RING_CTRL && pstrb[0] && pwdata[0]) begin
          ring_halted <= 1'b0;
        end
      end
    end
  end else begin : g_no_ring
    assign ring_enable = 1'b0;
    assign ring_base   = '0;
    assign ring_size   = '0;
    assign ring_tail   = '0;
    assign ring_halted = 1'b0;
  end

  // Reset the ring head on every write of the base or size, whatever the strobes
  assign ring.head_clear = CPE && write_access && (address == ADDR_RING_BASE_LO ||
      address == ADDR_RING_BASE_HI || address == ADDR_RING_SIZE);

  assign ring.enable = ring_enable;
  assign ring.base = ring_base;
  assign ring.size = ring_size;
  assign ring.tail = ring_tail;
  assign ring.halted = ring_halted;

endmodule
