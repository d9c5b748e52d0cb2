# Packet stream buffer at full size: k-induction, depth 8, for the RE stream
# (64-beat buffer, packets of up to 96 beats) and the channel stream (32-beat
# buffer, packets of up to 16 beats). The read engine is replaced by free
# inputs under its own rules, which the read proof asserts. Read data is free.
# Reset may come in any cycle. The drain bound is a counter in the checker, so
# the induction proves it for a drain of any length.

[tasks]
re
ch
cover

[options]
re: mode prove
re: depth 8
ch: mode prove
ch: depth 8
cover: mode cover
cover: vcd_sim on
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
re: read_slang -G DEPTH=64 -G PACKET_BEATS_MAX=96 --top pmd_dma_stream_props pmd_pkg.sv pmd_axis_if.sv pmd_dma_stream_if.sv pmd_ram_1r1w_free.sv pmd_dma_stream.sv pmd_dma_read_checker.sv pmd_dma_read_bind.sv pmd_dma_stream_props.sv
ch: read_slang -G DEPTH=32 -G PACKET_BEATS_MAX=16 --top pmd_dma_stream_props pmd_pkg.sv pmd_axis_if.sv pmd_dma_stream_if.sv pmd_ram_1r1w_free.sv pmd_dma_stream.sv pmd_dma_read_checker.sv pmd_dma_read_bind.sv pmd_dma_stream_props.sv
cover: read_slang -G DEPTH=16 -G PACKET_BEATS_MAX=3 --top pmd_dma_stream_props pmd_pkg.sv pmd_axis_if.sv pmd_dma_stream_if.sv pmd_ram_1r1w_free.sv pmd_dma_stream.sv pmd_dma_read_checker.sv pmd_dma_read_bind.sv pmd_dma_stream_props.sv
prep -top pmd_dma_stream_props

[files]
../../rtl/pmd_pkg.sv
../../rtl/pmd_axis_if.sv
../../rtl/pmd_dma_stream_if.sv
pmd_ram_1r1w_free.sv
../../rtl/pmd_dma_stream.sv
../sva/pmd_dma_read_checker.sv
../sva/pmd_dma_read_bind.sv
pmd_dma_stream_props.sv
