// Descriptor decode and check

module pmd_desc_check
  import pmd_pkg::*;
#(
    parameter int unsigned NR  = NR_HS,
    parameter bit          CPE = 1'b0
) (
    input  logic        [DESC_WORDS-1:0][APB_DATA_W-1:0] image,
    input  logic        [     SLOTS-1:0]                 held,
    input  logic        [  JOB_ID_W-1:0]                 held_id[SLOTS],
    output desc_t                                        desc,
    output fault_code_e                                  fault
);

  localparam int unsigned MIN_RBS = CPE ? MIN_RBS_CPE : MIN_RBS_HS;
  localparam int unsigned ADDR_ALIGN_BITS = 4;

  logic             field_error;
  logic             address_error;
  logic [SLOTS-1:0] same_id;
  logic             unused_reserved;

  // Unpack the fields
  always_comb begin
    desc             = '0;
    desc.job_id      = image[0][7:0];
    desc.layers      = image[0][11:8];
    desc.modulation  = mod_e'(image[0][13:12]);
    desc.k           = image[0][20:16];
    desc.det_mode    = det_mode_e'(image[0][25:24]);
    desc.bank        = image[0][28];
    desc.sigma       = image[1][SIGMA_W-1:0];
    desc.gain        = image[2][GAIN_W-1:0];
    desc.clip        = image[2][16+:CLIP_W];
    desc.group_rbs   = image[3][2:0];
    desc.group_count = image[3][16+:GROUP_COUNT_W];
    if (CPE) begin
      desc.channel_addr = {image[5], image[4]};
      desc.re_addr      = {image[7], image[6]};
      desc.llr_addr     = {image[9], image[8]};
    end
  end

  // Reserved bits and words carry nothing
  assign unused_reserved = ^image;

  // Check fields in range
  always_comb begin
    field_error = 1'b0;
    if (desc.layers == '0 || 32'(desc.layers) > NR) field_error = 1'b1;
    if (image[0][13:12] == 2'd3) field_error = 1'b1;
    if (desc.k == '0 || 32'(desc.k) > K_MAX) field_error = 1'b1;
    if (image[0][25:24] == 2'd3) field_error = 1'b1;
    if (desc.clip == '0) field_error = 1'b1;
    if (32'(desc.group_rbs) < MIN_RBS || 32'(desc.group_rbs) > MAX_RBS) field_error = 1'b1;
    if (desc.group_count == '0) field_error = 1'b1;
  end

  // Check buffer alignment
  assign address_error = CPE && (desc.channel_addr[ADDR_ALIGN_BITS-1:0] != '0 ||
                                 desc.re_addr[ADDR_ALIGN_BITS-1:0] != '0 ||
                                 desc.llr_addr[ADDR_ALIGN_BITS-1:0] != '0);

  // Compare the ID with every held slot
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      same_id[slot] = held[slot] && held_id[slot] == desc.job_id;
    end
  end

  // Take the first failing rule
  always_comb begin
    if (field_error || address_error) begin
      fault = FAULT_DESC_FIELD;
    end else if (same_id != '0) begin
      fault = FAULT_DESC_DUP_ID;
    end else begin
      fault = FAULT_NONE;
    end
  end

endmodule
