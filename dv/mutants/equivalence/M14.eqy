# M14 is equivalent: pmd_mve's result tag differs only in cycles without out.valid

[gold]
read_verilog -sv -lib gold/dv/macros/fake*.sv
read_slang --dir-prefix gold/ -f gold/rtl/pmd_hs.f gold/dv/tests/unit/pmd_mve_tb.sv --top pmd_mve_tb

[gate]
read_verilog -sv -lib gate/dv/macros/fake*.sv
read_slang --dir-prefix gate/ -f gate/rtl/pmd_hs.f gate/dv/tests/unit/pmd_mve_tb.sv --top pmd_mve_tb

# Show the tag only with out.valid, as both detectors sample it
[script]
read_verilog -sv <<EOT
module pmd_mve_seen (
  input clk,
  input rst_n,
  input re_valid,
  input [4:0] re_ctx,
  input [5:0] re_seq,
  input [5:0] re_index,
  input re_first,
  input re_last,
  input re_kbest,
  input [4:0] re_y_overflow,
  input [83:0] re_y_re,
  input [83:0] re_y_im,
  input param_valid,
  input [4:0] param_ctx,
  input param_kbest,
  input [287:0] param_f_re,
  input [287:0] param_f_im,
  input [5:0] param_mve_shift,
  output [25:0] out_seen,
  output [79:0] out_x_re,
  output [79:0] out_x_im
);
  wire out_valid;
  wire [24:0] out_tag;
  pmd_mve_tb tb (
    .clk(clk), .rst_n(rst_n),
    .re_valid(re_valid), .re_ctx(re_ctx), .re_seq(re_seq), .re_index(re_index),
    .re_first(re_first), .re_last(re_last), .re_kbest(re_kbest),
    .re_y_overflow(re_y_overflow), .re_y_re(re_y_re), .re_y_im(re_y_im),
    .param_valid(param_valid), .param_ctx(param_ctx), .param_kbest(param_kbest),
    .param_f_re(param_f_re), .param_f_im(param_f_im), .param_mve_shift(param_mve_shift),
    .out_valid(out_valid), .out_ctx(out_tag[24:20]), .out_seq(out_tag[19:14]),
    .out_index(out_tag[13:8]), .out_first(out_tag[7]), .out_last(out_tag[6]),
    .out_kbest(out_tag[5]), .out_y_overflow(out_tag[4:0]),
    .out_x_re(out_x_re), .out_x_im(out_x_im)
  );
  assign out_seen = {out_valid, out_valid ? out_tag : 25'd0};
endmodule
EOT
blackbox pmd_ram_1r1w*
prep -flatten -top pmd_mve_seen
memory_map
opt_clean

# Name only ports, registers and box pins, to keep the partitions few
rename -hide w:* i:* %d o:* %d t:*dff* %co:+[Q] w:* %i %d t:pmd_* %x w:* %i %d

# Start with out.valid low, the state that every reset leaves
setattr -set init 1'0 w:tb.vec.valid

# Keep the result register and its aliases inside one partition
[match *]
gold-nomatch out_valid
gate-nomatch out_valid
gold-nomatch out_tag
gate-nomatch out_tag
gold-nomatch tb.out_*
gate-nomatch tb.out_*
gold-nomatch tb.vec.valid
gate-nomatch tb.vec.valid
gold-nomatch tb.vec.tag
gate-nomatch tb.vec.tag

# Keep out.valid inside the partition of the shown tag
[partition *]
sticky out_seen

# Use sby, because the sat strategy passed a known non-equivalent sequential partition
[strategy sby]
use sby
