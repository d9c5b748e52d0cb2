// RE issue and y scaling

module pmd_re_issue #(
    parameter int unsigned NR = 4,
    parameter int unsigned NT_MAX = 4,
    parameter int unsigned Y_W = 21,
    parameter int unsigned RE_INTERVAL = 4,
    // Cycles for a K-best RE of the slow class to leave every tree level
    parameter int unsigned KBEST_DRAIN = 2 * NT_MAX * pmd_pkg::KBEST_LEVEL_SLOW + 18
) (
    input logic clk,
    input logic rst_n,

    pmd_rebuf_if.issue    rebuf,
    pmd_grp_info_if.sink  info,
    pmd_grp_param_if.sink param,
    pmd_release_if.sink   release_bus,
    pmd_abort_if.issue    abort_bus,
    pmd_re_if.source      re
);

  import pmd_pkg::*;

  localparam int unsigned LANES = NR / 2;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned WIDE_W = IQ_W + 18;
  localparam int unsigned GAP_W = $clog2(2 * RE_INTERVAL);
  localparam int unsigned OUTSTANDING_W = ROB_W + 1;
  localparam int unsigned OVERFLOW_W = 5;
  localparam int unsigned DRAIN_W = $clog2(KBEST_DRAIN + 1);

  // Local copy of each context
  logic        [          CTX-1:0] held;
  logic        [          CTX-1:0] malformed;
  logic        [          CTX-1:0] ready;
  logic        [          CTX-1:0] kbest;
  logic        [          CTX-1:0] slow;
  logic        [   RE_COUNT_W-1:0] re_count     [  CTX];
  logic        [      SHIFT_W-1:0] shift        [  CTX];
  logic        [       SLOT_W-1:0] slot         [  CTX];
  logic        [              3:0] layers       [  CTX];
  mod_e                            modulation   [  CTX];

  // Issue state
  logic        [        CTX_W-1:0] current;
  logic        [   RE_COUNT_W-1:0] re_index;
  logic        [        GAP_W-1:0] gap;
  logic        [      DRAIN_W-1:0] drain;
  logic                            draining;
  logic        [OUTSTANDING_W-1:0] outstanding;
  logic        [        ROB_W-1:0] seq;
  logic        [       RE_BUF_W:0] read_pointer;
  logic                            skip;
  logic                            aborted;
  logic                            cut;
  logic                            issue;
  logic                            last;
  logic                            finish;

  // Read and scale pipeline
  logic        [       AXIS_W-1:0] read_data    [LANES];
  logic                            stage1_valid;
  re_tag_t                         stage1_tag;
  logic        [      SHIFT_W-1:0] stage1_shift;
  logic        [            Y_W:0] scaled_re    [   NR];
  logic        [            Y_W:0] scaled_im    [   NR];
  logic                            stage2_valid;
  re_tag_t                         stage2_tag;
  logic signed [          Y_W-1:0] stage2_re    [   NR];
  logic signed [          Y_W-1:0] stage2_im    [   NR];
  logic        [         2*NR-1:0] stage2_over;

  // Saturate y * 2^shift to Y_W bits, top bit flags a change
  function automatic logic [Y_W:0] scale_y(logic [IQ_W-1:0] value, logic [SHIFT_W-1:0] amount);
    logic signed [WIDE_W-1:0] wide;
    logic signed [WIDE_W-1:0] upper;
    logic signed [WIDE_W-1:0] lower;
    wide  = WIDE_W'($signed(value)) <<< amount;
    upper = WIDE_W'((64'sd1 <<< (Y_W - 1)) - 1);
    lower = -WIDE_W'(64'sd1 <<< (Y_W - 1));
    if (wide > upper) begin
      return {1'b1, upper[Y_W-1:0]};
    end else if (wide < lower) begin
      return {1'b1, lower[Y_W-1:0]};
    end
    return {1'b0, wide[Y_W-1:0]};
  endfunction

  // Record groups and their parameters by context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held  <= '0;
      ready <= '0;
    end else begin
      if (finish) begin
        held[current]  <= 1'b0;
        ready[current] <= 1'b0;
      end
      if (info.valid) begin
        held[info.ctx] <= 1'b1;
      end
      if (param.store[PARAM_RE_ISSUE]) begin
        ready[param.ctx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (info.valid) begin
      malformed[info.ctx]  <= info.malformed;
      re_count[info.ctx]   <= info.re_count;
      shift[info.ctx]      <= SHIFT_W'(info.exponent) + SHIFT_W'(mod_shift(info.modulation));
      slow[info.ctx]       <= 32'(info.k) > K_FAST_MAX;
      slot[info.ctx]       <= info.slot;
      layers[info.ctx]     <= info.layers;
      modulation[info.ctx] <= info.modulation;
    end
    if (param.store[PARAM_RE_ISSUE]) begin
      kbest[param.ctx] <= param.kbest;
    end
  end

  // Drain the tree before a fast K-best RE follows a slow one
  // Tree levels have a fixed latency per speed class, so a fast RE that
  // overtook a slow one would meet a sorter engine that is still busy.
  assign draining = kbest[current] && !slow[current] && (drain != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain <= '0;
    end else if (issue && kbest[current] && slow[current]) begin
      drain <= DRAIN_W'(KBEST_DRAIN);
    end else if (drain != '0) begin
      drain <= drain - 1'b1;
    end
  end

  // Issue the current group's REs, skipping a malformed group
  assign skip = held[current] && malformed[current];
  assign issue = held[current] && !malformed[current] && ready[current] && (gap == '0) &&
      (outstanding < OUTSTANDING_W'(ROB_DEPTH)) && !draining && !aborted;
  assign last = re_index == re_count[current] - 1'b1;
  assign finish = skip || cut || (issue && last);

  // Cut an aborted group short
  // The cut waits for the group's parameters, so that no parameter broadcast
  // can arrive for a context after it has been freed and allocated again.
  assign aborted = abort_bus.job_aborted[slot[current]];
  assign cut = held[current] && !malformed[current] && ready[current] && aborted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current      <= '0;
      re_index     <= '0;
      gap          <= '0;
      outstanding  <= '0;
      seq          <= '0;
      read_pointer <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(issue) - OUTSTANDING_W'(release_bus.rob_free);
      if (finish) begin
        current  <= current + 1'b1;
        re_index <= '0;
      end else if (issue) begin
        re_index <= re_index + 1'b1;
      end
      if (issue) begin
        // K-best groups above the fast list size run at half rate
        gap          <= (kbest[current] && slow[current]) ? GAP_W'(2 * RE_INTERVAL - 1) :
            GAP_W'(RE_INTERVAL - 1);
        seq <= seq + 1'b1;
        read_pointer <= read_pointer + 1'b1;
      end else if (gap != '0) begin
        gap <= gap - 1'b1;
      end
      if (cut) begin
        read_pointer <= read_pointer + (RE_BUF_W + 1)'(re_count[current] - re_index);
      end
    end
  end

  // Tell the packer how many REs each group was given
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_bus.issue_end_valid <= 1'b0;
    end else begin
      abort_bus.issue_end_valid <= finish;
    end
    abort_bus.issue_end_ctx <= current;
    if (skip) begin
      abort_bus.issue_end_count <= '0;
    end else if (cut) begin
      abort_bus.issue_end_count <= re_index;
    end else begin
      abort_bus.issue_end_count <= re_count[current];
    end
  end

  assign rebuf.read_pointer = read_pointer;

  // RE buffer, one bank per beat of an RE
  for (genvar lane = 0; lane < LANES; lane++) begin : g_bank
    pmd_ram_1r1w #(
        .DEPTH(RE_BUF_DEPTH),
        .WIDTH(AXIS_W)
    ) u_bank (
        .clk          (clk),
        .write_enable (rebuf.write_enable && (32'(rebuf.write_lane) == lane)),
        .write_address(rebuf.write_address),
        .write_data   (rebuf.write_data),
        .read_enable  (issue),
        .read_address (read_pointer[RE_BUF_W-1:0]),
        .read_data    (read_data[lane])
    );
  end

  // Tag the RE while its words are read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= issue;
    end
    if (issue) begin
      stage1_tag.ctx        <= current;
      stage1_tag.seq        <= seq;
      stage1_tag.re_index   <= re_index;
      stage1_tag.first      <= re_index == '0;
      stage1_tag.last       <= last;
      stage1_tag.kbest      <= kbest[current];
      stage1_tag.layers     <= layers[current];
      stage1_tag.modulation <= modulation[current];
      stage1_tag.y_overflow <= '0;
      stage1_shift          <= shift[current];
    end
  end

  // Scale every component by the group's exponent and modulation shift
  always_comb begin
    for (int r = 0; r < NR; r++) begin
      scaled_re[r] = scale_y(read_data[r/2][32*(r%2)+:IQ_W], stage1_shift);
      scaled_im[r] = scale_y(read_data[r/2][32*(r%2)+16+:IQ_W], stage1_shift);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
    stage2_tag <= stage1_tag;
    for (int r = 0; r < NR; r++) begin
      stage2_re[r]       <= scaled_re[r][Y_W-1:0];
      stage2_im[r]       <= scaled_im[r][Y_W-1:0];
      stage2_over[2*r]   <= scaled_re[r][Y_W];
      stage2_over[2*r+1] <= scaled_im[r][Y_W];
    end
  end

  // Count overflows into the tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      re.valid <= 1'b0;
    end else begin
      re.valid <= stage2_valid;
    end
    re.tag <= stage2_tag;
    re.tag.y_overflow <= OVERFLOW_W'($countones(stage2_over));
    re.y_re <= stage2_re;
    re.y_im <= stage2_im;
  end

  logic unused_commit;
  assign unused_commit = ^rebuf.commit_pointer;

endmodule
