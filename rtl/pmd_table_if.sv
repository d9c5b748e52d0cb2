// Threshold and bit-label table read ports

// Read data follows its index in the same cycle.

interface pmd_table_if (
    input logic clk,
    input logic rst_n
);

  import pmd_pkg::*;

  // Threshold look-up
  logic                     threshold_bank;
  mod_e                     threshold_mod;
  logic [BUCKET_W-1:0]      threshold_bucket;
  logic [METRIC_W-1:0]      threshold;

  // Bit-label look-up
  logic                     label_bank;
  mod_e                     label_mod;
  logic [ PAM_MAX-1:0][3:0] axis_label;
  logic [   Q_MAX-1:0][3:0] bit_map;

  modport regs(
      input threshold_bank,
      input threshold_mod,
      input threshold_bucket,
      output threshold,
      input label_bank,
      input label_mod,
      output axis_label,
      output bit_map
  );

  modport threshold_user(
      output threshold_bank,
      output threshold_mod,
      output threshold_bucket,
      input threshold
  );

  modport label_user(output label_bank, output label_mod, input axis_label, input bit_map);

endinterface
