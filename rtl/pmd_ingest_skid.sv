// Stream input buffer

module pmd_ingest_skid #(
    parameter bit KEEP_USER = 1'b1
) (
    input logic clk,
    input logic rst_n,

    pmd_axis_if.sink stream,

    output logic                       head_valid,
    output logic [pmd_pkg::AXIS_W-1:0] head_data,
    output logic                       head_last,
    output logic                       head_user,
    input  logic                       pop
);

  import pmd_pkg::*;

  logic [AXIS_W-1:0] entry_data  [2];
  logic              entry_last  [2];
  logic [       1:0] count;
  logic              write_index;
  logic              read_index;
  logic              push;
  logic              take;

  // Keep tready off the input data path, and low in reset
  assign stream.tready = rst_n && (count != 2'd2);

  assign push = stream.tvalid && stream.tready;
  assign take = pop && head_valid;

  assign head_valid = count != 2'd0;
  assign head_data = entry_data[read_index];
  assign head_last = entry_last[read_index];

  // Store beats
  always_ff @(posedge clk) begin
    if (push) begin
      entry_data[write_index] <= stream.tdata;
      entry_last[write_index] <= stream.tlast;
    end
  end

  // Store the read-error mark
  if (KEEP_USER) begin : g_user
    logic entry_user[2];

    always_ff @(posedge clk) begin
      if (push) begin
        entry_user[write_index] <= stream.tuser[0];
      end
    end

    assign head_user = entry_user[read_index];
  end else begin : g_no_user
    logic unused_user;
    assign unused_user = stream.tuser[0];
    assign head_user   = 1'b0;
  end

  // Advance pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count       <= '0;
      write_index <= 1'b0;
      read_index  <= 1'b0;
    end else begin
      count <= count + 2'(push) - 2'(take);
      if (push) begin
        write_index <= !write_index;
      end
      if (take) begin
        read_index <= !read_index;
      end
    end
  end

endmodule
